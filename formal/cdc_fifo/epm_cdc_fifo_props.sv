// ============================================================================
// epm_cdc_fifo_props.sv  Shadow-store properties of the clock-crossing FIFO
// ============================================================================

module epm_cdc_fifo_props #(
    parameter int WIDTH      = 8,
    parameter int DEPTH_LOG2 = 3
) (
    input logic                  i_wr_clk,
    input logic                  i_wr_rst_n,
    input logic                  i_push_ok,
    input logic                  i_wr_clear,
    input logic [DEPTH_LOG2-1:0] i_wr_slot,
    input logic [     WIDTH-1:0] i_wr_data,
    input logic                  i_wr_ready,
    input logic                  i_wr_full,
    input logic                  i_rd_clk,
    input logic                  i_rd_rst_n,
    input logic                  i_pop_ok,
    input logic [DEPTH_LOG2-1:0] i_rd_slot,
    input logic [     WIDTH-1:0] i_rd_data,
    input logic                  i_rd_ready,
    input logic                  i_rd_empty
);

  localparam int DEPTH = 1 << DEPTH_LOG2;

  // Longest wait in read cycles for a stored word to show as not empty
  localparam int SHOW_LIMIT = 6;

  // ---- Shadow store ----
  // A slot holds a word while its set and clear toggles differ. The write
  // side owns the set toggles and the read side the clear toggles, so that
  // each domain writes only its own registers. Every flush, whichever side
  // asks for it, clears the write pointer, and that clear discards every
  // stored word. The read side is stopped from before that clear until the
  // flush ends, so no pop falls between the two pointer clears.
  // Checker state starts empty rather than from reset, for the solver.
  // verilator lint_off PROCASSINIT
  logic [DEPTH-1:0]            set_r = '0;
  logic [DEPTH-1:0]            clr_r = '0;
  logic [      3:0]            wait_r = '0;
  // verilator lint_on PROCASSINIT
  logic [DEPTH-1:0][WIDTH-1:0] data_r;
  logic [DEPTH-1:0][DEPTH-1:0] older_r;
  logic [DEPTH-1:0]            held;

  assign held = set_r ^ clr_r;

  // A pushed slot records the words held before it, and it leaves the
  // older set of every other slot, because its new word is the youngest.
  always_ff @(posedge i_wr_clk) begin
    if (i_wr_clear) begin
      set_r <= clr_r;
    end else if (i_push_ok) begin
      set_r[i_wr_slot]  <= !set_r[i_wr_slot];
      data_r[i_wr_slot] <= i_wr_data;
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (slot == int'(i_wr_slot)) begin
          older_r[slot] <= held & ~(DEPTH'(1) << i_wr_slot);
        end else begin
          older_r[slot][i_wr_slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (i_pop_ok) begin
      clr_r[i_rd_slot] <= !clr_r[i_rd_slot];
    end
  end

  // Read cycles with a stored word while the running read side shows empty
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n || !i_rd_ready || !i_rd_empty || (held == '0)) begin
      wait_r <= '0;
    end else if (wait_r != 4'hf) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // ---- Properties ----
  p_no_overwrite :
  assert property (@(posedge i_wr_clk) !i_push_ok || !held[i_wr_slot]);

  p_pop_held :
  assert property (@(posedge i_rd_clk) !i_pop_ok || held[i_rd_slot]);

  p_pop_data :
  assert property (@(posedge i_rd_clk) !i_pop_ok || (i_rd_data == data_r[i_rd_slot]));

  p_pop_oldest :
  assert property (@(posedge i_rd_clk) !i_pop_ok || ((held & older_r[i_rd_slot]) == '0));

  p_shows_word :
  assert property (@(posedge i_rd_clk) wait_r <= 4'(SHOW_LIMIT));

  // ---- Reach of the proof ----
`ifdef FORMAL
  logic discarded_r = 1'b0;

  always_ff @(posedge i_wr_clk) begin
    if (i_wr_clear && (held != '0)) discarded_r <= 1'b1;
  end

  c_push :
  cover property (@(posedge i_wr_clk) i_push_ok);

  c_pop :
  cover property (@(posedge i_rd_clk) i_pop_ok);

  c_full :
  cover property (@(posedge i_wr_clk) i_wr_rst_n && i_wr_ready && i_wr_full);

  c_flush :
  cover property (@(posedge i_wr_clk) i_wr_clear);

  // A flush after traffic lies beyond the proof depth
`ifdef FV_FLUSH_COVER
  c_flush_discards :
  cover property (@(posedge i_wr_clk) i_wr_clear && (held != '0));

  c_pop_after_flush :
  cover property (@(posedge i_rd_clk) i_pop_ok && discarded_r);
`endif
`else
  logic unused_cover_inputs;
  assign unused_cover_inputs = ^{i_wr_rst_n, i_wr_ready, i_wr_full};
`endif

endmodule
