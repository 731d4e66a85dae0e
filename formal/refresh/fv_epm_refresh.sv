// ============================================================================
// fv_epm_refresh.sv  Formal harness of the refresh engine
// ============================================================================

module fv_epm_refresh
  import epm_pkg::*;
#(
    parameter bit SAME_BANK     = 1'b0,
    parameter int SERVICE       = 4,
    parameter int REFI_MIN      = 256,
    parameter int REFI_MAX      = 256,
    parameter int POSTPONE_MAX  = 3,
    parameter int SERVICE_BOUND = 60
) (
    input logic             clk,
    input logic             rst_n,
    input epm_refresh_cfg_t cfg,
    input epm_timing_t      timing,
    input logic             temp_hot,
    input logic             ref_done,
    input epm_lat_wait_t    lat_wait
);

  // The harness reads the valid, rank and urgent fields of the request
  // only, and the firmware queue stays idle.
  // verilator lint_off UNUSEDSIGNAL
  epm_ref_req_t        ref_req;
  logic                ref_keep;
  logic          [4:0] fw_count;
  epm_fw_issue_t       fw_issue;
  logic                fw_pause;
  logic                fw_idle;
  // verilator lint_on UNUSEDSIGNAL

  epm_refresh u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_enable  (1'b1),
      .i_cfg     (cfg),
      .i_timing  (timing),
      .i_temp_hot(temp_hot),
      .o_ref_req (ref_req),
      .o_ref_keep(ref_keep),
      .i_ref_done(ref_done),
      .i_lat_wait(lat_wait),
      .i_fw_push (1'b0),
      .i_fw_cmd  ('0),
      .o_fw_count(fw_count),
      .o_fw_issue(fw_issue),
      .o_fw_pause(fw_pause),
      .i_fw_done (1'b0),
      .o_fw_idle (fw_idle)
  );

  // ---- Reset in the first cycle ----
  // The start flag has no reset of its own, because it is what tells the
  // first cycle apart.
  // verilator lint_off PROCASSINIT
  logic started_r = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) started_r <= 1'b1;

  m_reset_first :
  assume property (@(posedge clk) started_r || !rst_n);

  // ---- Settings ----
  // Settings hold from the first cycle, in one refresh mode. The window must
  // leave room for the refreshes owed by both ranks.
  epm_refresh_cfg_t cfg_r;

  always_ff @(posedge clk) cfg_r <= cfg;

  m_cfg_stable :
  assume property (@(posedge clk) !started_r || (cfg == cfg_r));
  m_cfg_enable :
  assume property (@(posedge clk) cfg.enable);
  m_cfg_mode :
  assume property (@(posedge clk) cfg.same_bank == SAME_BANK);
  m_cfg_postpone_min :
  assume property (@(posedge clk) cfg.postpone_max != '0);
  m_cfg_postpone_max :
  assume property (@(posedge clk) cfg.postpone_max <= 4'(POSTPONE_MAX));
  m_cfg_refi_min :
  assume property (@(posedge clk) cfg.t_refi >= REFI_W'(REFI_MIN));
  m_cfg_refi_max :
  assume property (@(posedge clk) cfg.t_refi <= REFI_W'(REFI_MAX));

  // ---- Scheduler ----
  // A refresh finishes only while requested, and an urgent request finishes
  // within SERVICE cycles, which stands for the bank timing of the scheduler.
  logic [7:0] service_r;

  always_ff @(posedge clk) begin
    if (!rst_n || !(ref_req.valid && ref_req.urgent) || ref_done) service_r <= '0;
    else if (service_r != '1) service_r <= service_r + 1'b1;
  end

  m_done_requested :
  assume property (@(posedge clk) !ref_done || ref_req.valid);
  m_urgent_served :
  assume property (@(posedge clk)
    !rst_n || !(ref_req.valid && ref_req.urgent) || ref_done || (service_r < 8'(SERVICE - 1)));

  // ---- Bound on an urgent rank ----
  // Cycles from a rank turning urgent to its next refresh finishing
  logic [RANKS-1:0][7:0] urgent_wait_r;

  for (genvar r = 0; r < RANKS; r++) begin : g_wait
    logic finish;

    assign finish = ref_done && (ref_req.rank == 1'(r));

    always_ff @(posedge clk) begin
      if (!rst_n || !u_dut.urgent[r] || finish) urgent_wait_r[r] <= '0;
      else if (urgent_wait_r[r] != '1) urgent_wait_r[r] <= urgent_wait_r[r] + 1'b1;
    end

    p_urgent_bound :
    assert property (@(posedge clk) !rst_n || (urgent_wait_r[r] <= 8'(SERVICE_BOUND)));
  end

endmodule
