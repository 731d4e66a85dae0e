// ============================================================================
// epm_cdc_fifo_props.sv  Shadow-store properties of the clock-crossing FIFO
// ============================================================================

module epm_cdc_fifo_props #(
    parameter int WIDTH      = 8,
    parameter int DEPTH_LOG2 = 3
) (
    input logic                  i_wr_clk,
    input logic                  i_rd_clk,
    input logic                  i_push_ok,
    input logic [DEPTH_LOG2-1:0] i_wr_slot,
    input logic [     WIDTH-1:0] i_wr_data,
    input logic                  i_pop_ok,
    input logic [DEPTH_LOG2-1:0] i_rd_slot,
    input logic [     WIDTH-1:0] i_rd_data
);

  localparam int DEPTH = 1 << DEPTH_LOG2;

  // ---- Shadow store ----
  // A slot is fresh from its push until its pop. The write side owns the set
  // bits and the read side the clear bits, so that each domain writes only
  // its own registers. A flush discards words without a pop, so a push may
  // land on a slot that is still fresh.
  // verilator lint_off PROCASSINIT
  logic [DEPTH-1:0]            set_r = '0;
  logic [DEPTH-1:0]            clr_r = '0;
  // verilator lint_on PROCASSINIT
  logic [DEPTH-1:0][WIDTH-1:0] data_r;
  logic [DEPTH-1:0]            fresh;

  assign fresh = set_r ^ clr_r;

  always_ff @(posedge i_wr_clk) begin
    if (i_push_ok) begin
      set_r[i_wr_slot]  <= !clr_r[i_wr_slot];
      data_r[i_wr_slot] <= i_wr_data;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (i_pop_ok) begin
      clr_r[i_rd_slot] <= set_r[i_rd_slot];
    end
  end

  // ---- Properties ----
  // Every pop takes a word pushed after the last pop of its slot, so nothing
  // is popped twice, and the word is the one last written there.
  p_pop_fresh :
  assert property (@(posedge i_rd_clk) !i_pop_ok || fresh[i_rd_slot]);

  p_pop_data :
  assert property (@(posedge i_rd_clk) !i_pop_ok || (i_rd_data == data_r[i_rd_slot]));

endmodule
