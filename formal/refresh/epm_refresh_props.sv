// ============================================================================
// epm_refresh_props.sv  Postponement and urgency bounds of the refresh engine
// ============================================================================

module epm_refresh_props
  import epm_pkg::*;
#(
    parameter int OWED_W = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_restart,
    input logic              i_same_bank,
    input logic [OWED_W-1:0] i_postpone_max,
    input logic [OWED_W-1:0] i_owed_0,
    input logic [OWED_W-1:0] i_owed_1,
    input logic [ RANKS-1:0] i_urgent,
    input logic [ RANKS-1:0] i_finish,
    input logic              i_req_valid,
    input logic              i_req_urgent
);

  // Cycles an urgent rank may go without an urgent request on the port
  localparam int PRESENT_CYCLES = 2;
  // Refreshes of the other rank that may finish ahead of an urgent rank
  localparam int TURNS_ALL_BANK = 1;
  localparam int TURNS_SAME_BANK = 8;

  logic [OWED_W-1:0] owed[RANKS];

  assign owed[0] = i_owed_0;
  assign owed[1] = i_owed_1;

  // ---- History ----
  // verilator lint_off PROCASSINIT
  logic [2:0] unpresented_r = '0;
  logic [RANKS-1:0][3:0] turns_r = '0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || (i_urgent == '0) || (i_req_valid && i_req_urgent)) begin
      unpresented_r <= '0;
    end else if (unpresented_r != '1) begin
      unpresented_r <= unpresented_r + 1'b1;
    end
  end

  for (genvar r = 0; r < RANKS; r++) begin : g_turns
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart || !i_urgent[r] || i_finish[r]) begin
        turns_r[r] <= '0;
      end else if (i_finish[1-r] && (turns_r[r] != '1)) begin
        turns_r[r] <= turns_r[r] + 1'b1;
      end
    end
  end

  // ---- Properties ----
  // An urgent rank sees an urgent request within two cycles
  p_urgent_presented :
  assert property (@(posedge i_clk) !i_rst_n || i_restart || (unpresented_r <= 3'(PRESENT_CYCLES)));

  for (genvar r = 0; r < RANKS; r++) begin : g_rank
    // Owed refreshes stay within the programmed postponement
    p_owed_limit :
    assert property (@(posedge i_clk) !i_rst_n || i_restart || (owed[r] <= i_postpone_max));

    // The other rank finishes at most one credit ahead of an urgent rank, or
    // two rounds in same-bank mode
    p_urgent_turns :
    assert property (@(posedge i_clk)
      !i_rst_n || i_restart ||
      (turns_r[r] <= (i_same_bank ? 4'(TURNS_SAME_BANK) : 4'(TURNS_ALL_BANK))));
  end

endmodule
