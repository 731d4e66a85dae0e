// ============================================================================
// epm_tb_probe.sv  Stage occupancy and wait counts, direct build
// ============================================================================

// Instantiated in tb_direct and enabled with +probe. Every +probe_interval
// core cycles it prints per-cycle means of the occupancy and wait counts of
// each stage a read passes, from the pool to the host's response credits.
module epm_tb_probe
  import epm_pkg::*;
(
    input logic i_clk
);

  localparam int PORTS = DIRECT_PORTS;
  localparam int QUEUES = 2 * PORTS;

  bit     enabled;
  int     interval;
  longint cycles;
  longint arrivals;
  longint pooled;
  longint heads;
  longint eligible;
  longint held;
  longint no_entry;
  longint no_limit;
  longint out_profile;
  longint grants_host;
  longint grants_clear;
  longint bypasses;
  longint adm_host;
  longint adm_clear;
  longint clear_demand;
  longint clear_behind;
  longint clear_ready;
  longint trk_reads    [SUBCHANNELS];
  longint trk_writes   [SUBCHANNELS];
  longint queue_reads  [SUBCHANNELS];
  longint queue_writes [SUBCHANNELS];
  longint drain        [SUBCHANNELS];
  longint rd_cmds      [SUBCHANNELS];
  longint wr_cmds      [SUBCHANNELS];
  longint line_stall   [      PORTS];
  longint line_moves   [      PORTS];
  longint rsp_buffered [      PORTS];
  longint rsp_credits  [      PORTS];
  longint reads_out    [      PORTS];

  initial begin
    enabled = $test$plusargs("probe");
    if (!$value$plusargs("probe_interval=%d", interval)) interval = 5000;
    clear();
  end

  function automatic void clear();
    cycles       = 0;
    arrivals     = 0;
    pooled       = 0;
    heads        = 0;
    eligible     = 0;
    held         = 0;
    no_entry     = 0;
    no_limit     = 0;
    out_profile  = 0;
    grants_host  = 0;
    grants_clear = 0;
    bypasses     = 0;
    adm_host     = 0;
    adm_clear    = 0;
    clear_demand = 0;
    clear_behind = 0;
    clear_ready  = 0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      trk_reads[sc]    = 0;
      trk_writes[sc]   = 0;
      queue_reads[sc]  = 0;
      queue_writes[sc] = 0;
      drain[sc]        = 0;
      rd_cmds[sc]      = 0;
      wr_cmds[sc]      = 0;
    end
    for (int port = 0; port < PORTS; port++) begin
      line_stall[port]   = 0;
      line_moves[port]   = 0;
      rsp_buffered[port] = 0;
      rsp_credits[port]  = 0;
      reads_out[port]    = 0;
    end
  endfunction

  function automatic real mean(input longint total);
    return real'(total) / real'(cycles);
  endfunction

  // ---- Sampling ----
  always @(posedge i_clk) begin
    if (enabled && tb_direct.ctl.core_rst_n && tb_direct.u_dut.u_core.o_enable) begin
      cycles++;
      arrivals += $countones(tb_direct.u_dut.u_core.i_hp_valid);
      for (int q = 0; q < QUEUES; q++) begin
        pooled += longint'(tb_direct.u_dut.u_core.u_qos.queue_count[q]);
      end
      heads += $countones(tb_direct.u_dut.u_core.u_qos.head_valid);
      eligible += $countones(tb_direct.u_dut.u_core.u_qos.req_valid[QUEUES-1:0]);
      for (int q = 0; q < QUEUES; q++) begin
        if (tb_direct.u_dut.u_core.u_qos.head_valid[q] &&
            !tb_direct.u_dut.u_core.u_qos.req_valid[q]) begin
          int sc;
          int host;
          bit parked;
          bit presented;
          bit write;
          parked    = tb_direct.u_dut.u_core.u_qos.park_ready[q];
          sc        = int'(parked ? tb_direct.u_dut.u_core.u_qos.park_sc[q] :
                                    tb_direct.u_dut.u_core.u_qos.head_sc[q]);
          host      = q / 2;
          write     = parked || tb_direct.u_dut.u_core.u_qos.head_write[q];
          presented = parked || (!tb_direct.u_dut.u_core.u_qos.head_hold[q] &&
              !(tb_direct.u_dut.u_core.u_qos.park_valid[q] &&
                (tb_direct.u_dut.u_core.u_qos.head_write[q] || tb_direct.u_dut.u_core.u_qos.head_same[q])));
          if (!presented) begin
            held++;
          end else if (!write &&
                       !(q % 2 ? tb_direct.u_dut.u_core.u_qos.read_ok_lat[sc] :
                                 tb_direct.u_dut.u_core.u_qos.read_ok_bw[sc])) begin
            no_entry++;
          end else if (write &&
                       !(q % 2 ? tb_direct.u_dut.u_core.u_qos.write_ok_lat[sc] :
                                 tb_direct.u_dut.u_core.u_qos.write_ok_bw[sc])) begin
            no_entry++;
          end else if (!write &&
                       !tb_direct.u_dut.u_core.u_qos.below_one[host]) begin
            no_limit++;
          end else begin
            out_profile++;
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (tb_direct.u_dut.u_core.u_qos.grant[k][QUEUES-1:0] != '0) grants_host++;
        if (tb_direct.u_dut.u_core.u_qos.grant[k][QUEUES]) grants_clear++;
        if (tb_direct.u_dut.u_core.u_qos.o_adm_valid[k]) begin
          if (tb_direct.u_dut.u_core.u_qos.o_adm_req[k].source == SRC_HOST) adm_host++;
          if (tb_direct.u_dut.u_core.u_qos.o_adm_req[k].source == SRC_CLEAR) adm_clear++;
        end
      end
      if (tb_direct.u_dut.u_core.u_qos.bypass_go) bypasses++;
      if (tb_direct.u_dut.u_core.u_qos.u_request.clear_demands_r != '0) clear_demand++;
      if (tb_direct.u_dut.u_core.u_qos.u_request.rate_acc_r[0] >= 18'd1024) clear_behind++;
      if (!tb_direct.u_dut.u_core.u_qos.clear_empty) clear_ready++;
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        trk_reads[sc] += PART_ENTRIES - longint'(tb_direct.u_dut.u_core.free_read[sc]);
        trk_writes[sc] += PART_ENTRIES - longint'(tb_direct.u_dut.u_core.free_write[sc]);
      end
      queue_reads[0] += $countones(tb_direct.u_dut.u_core.g_sc[0].u_sched.rd_valid);
      queue_reads[1] += $countones(tb_direct.u_dut.u_core.g_sc[1].u_sched.rd_valid);
      queue_reads[2] += $countones(tb_direct.u_dut.u_core.g_sc[2].u_sched.rd_valid);
      queue_reads[3] += $countones(tb_direct.u_dut.u_core.g_sc[3].u_sched.rd_valid);
      queue_writes[0] += $countones(tb_direct.u_dut.u_core.g_sc[0].u_sched.wr_valid);
      queue_writes[1] += $countones(tb_direct.u_dut.u_core.g_sc[1].u_sched.wr_valid);
      queue_writes[2] += $countones(tb_direct.u_dut.u_core.g_sc[2].u_sched.wr_valid);
      queue_writes[3] += $countones(tb_direct.u_dut.u_core.g_sc[3].u_sched.wr_valid);
      drain[0] += longint'(tb_direct.u_dut.u_core.g_sc[0].u_sched.write_mode);
      drain[1] += longint'(tb_direct.u_dut.u_core.g_sc[1].u_sched.write_mode);
      drain[2] += longint'(tb_direct.u_dut.u_core.g_sc[2].u_sched.write_mode);
      drain[3] += longint'(tb_direct.u_dut.u_core.g_sc[3].u_sched.write_mode);
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        if (tb_direct.u_dut.u_core.col_cmd[sc].valid) begin
          if (tb_direct.u_dut.u_core.col_cmd[sc].is_write) wr_cmds[sc]++;
          else rd_cmds[sc]++;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (tb_direct.u_dut.u_core.o_hp_line_valid[port]) begin
          if (tb_direct.u_dut.u_core.i_hp_line_ready[port]) line_moves[port]++;
          else line_stall[port]++;
        end
      end
      rsp_buffered[0] += 128 - $countones(tb_direct.u_dut.g_port[0].u_host_port.u_rsp_buf.free_r);
      rsp_buffered[1] += 128 - $countones(tb_direct.u_dut.g_port[1].u_host_port.u_rsp_buf.free_r);
      rsp_buffered[2] += 128 - $countones(tb_direct.u_dut.g_port[2].u_host_port.u_rsp_buf.free_r);
      rsp_buffered[3] += 128 - $countones(tb_direct.u_dut.g_port[3].u_host_port.u_rsp_buf.free_r);
      rsp_credits[0] += longint'(tb_direct.u_dut.g_port[0].u_host_port.u_credit.rsp_credit_r[0]);
      rsp_credits[1] += longint'(tb_direct.u_dut.g_port[1].u_host_port.u_credit.rsp_credit_r[0]);
      rsp_credits[2] += longint'(tb_direct.u_dut.g_port[2].u_host_port.u_credit.rsp_credit_r[0]);
      rsp_credits[3] += longint'(tb_direct.u_dut.g_port[3].u_host_port.u_credit.rsp_credit_r[0]);
      for (int port = 0; port < PORTS; port++) begin
        reads_out[port] += longint'(tb_direct.u_dut.u_core.u_qos.u_budget.reads_r[port]);
      end
      if (cycles == longint'(interval)) begin
        report();
        clear();
      end
    end
  end

  // ---- Report ----
  function automatic void report();
    string text;
    $display("probe: %0d cycles, arrivals %.3f/cycle, pooled %.1f, heads %.2f, eligible %.2f",
             cycles, mean(arrivals), mean(pooled), mean(heads), mean(eligible));
    $display(
        "probe: blocked heads per cycle: held %.2f, no tracker entry %.2f, read limit %.2f, profile %.2f",
        mean(held), mean(no_entry), mean(no_limit), mean(out_profile));
    $display("probe: grants/cycle host %.3f clear %.3f bypass %.3f, admitted host %.3f clear %.3f",
             mean(grants_host), mean(grants_clear), mean(bypasses), mean(adm_host), mean(adm_clear
             ));
    $display("probe: clear ready %.3f, at demand rank %.3f, behind its minimum rate %.3f", mean(
             clear_ready), mean(clear_demand), mean(clear_behind));
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      $display(
          "probe: sc%0d tracker reads %5.1f writes %5.1f, queue reads %5.1f writes %5.1f, drain %4.2f, RD %.3f WR %.3f per cycle",
          sc, mean(trk_reads[sc]), mean(trk_writes[sc]), mean(queue_reads[sc]), mean(
          queue_writes[sc]), mean(drain[sc]), mean(rd_cmds[sc]), mean(wr_cmds[sc]));
    end
    for (int port = 0; port < PORTS; port++) begin
      $display(
          "probe: port%0d line moves %.3f stalls %.3f, response buffer %5.1f, response credits %5.1f, reads outstanding %5.1f",
          port, mean(line_moves[port]), mean(line_stall[port]), mean(rsp_buffered[port]), mean(
          rsp_credits[port]), mean(reads_out[port]));
    end
  endfunction

  // ==========================================================================
  // Empty column slots
  // ==========================================================================

  // Each core cycle in which a subchannel's data bus carries no burst (no
  // column command in this cycle or the one before) is charged to the first
  // cause of the list below that holds. A test that opens the probe window
  // gets the table of that window when it closes. Otherwise +slot_table,
  // or a bandwidth test, prints the table of the whole run at its end. The
  // rules read the scheduler and the QoS unit and are approximate, and the
  // DRAM timing causes are told apart by the commands of the last few cycles.
  typedef enum int {
    SLOT_BUSY,
    SLOT_WRITE_MODE,
    SLOT_TRACKER_FULL,
    SLOT_HEAD_ELSEWHERE,
    SLOT_NO_GRANT,
    SLOT_NO_READ,
    SLOT_PICK,
    SLOT_TURNAROUND,
    SLOT_RCD,
    SLOT_COLUMN,
    SLOT_REFRESH,
    SLOT_FAW,
    SLOT_RRD,
    SLOT_BANK_BUSY,
    SLOT_CAUSES
  } slot_cause_e;

  localparam string SLOT_NAMES[SLOT_CAUSES] = '{
      "burst on the bus",
      "bus in write mode",
      "tracker partition full",
      "host head waits for another subchannel",
      "no admission grant",
      "no read queued",
      "pick pipeline (candidate not issued)",
      "write-to-read turnaround",
      "tRCD of a queued hit",
      "other column timing of a queued hit",
      "refresh requested, misses only",
      "tFAW, misses only",
      "tRRD, misses only",
      "tRP, tRAS or tRC, misses only"
  };

  // Cycles since the last column command, WR, ACT, and the fourth ACT back
  localparam int RECENT_WR = 18;
  localparam int RECENT_ACT = 14;
  localparam int RECENT_RRD = 3;
  localparam int RECENT_FAW = 10;

  bit          slot_on;
  bit          slot_started;
  bit          slot_reported;
  bit          window_open;
  bit          window_used;
  longint      slot_cycles;
  longint      slot_count   [SUBCHANNELS][SLOT_CAUSES];
  slot_cause_e slot_now     [SUBCHANNELS];

  initial begin
    string test;
    slot_on = $test$plusargs("slot_table");
    if ($value$plusargs("test=%s", test) && test.substr(0, 8) == "bandwidth") slot_on = 1'b1;
    slot_started  = 1'b0;
    slot_reported = 1'b0;
    window_open   = 1'b0;
    window_used   = 1'b0;
    slot_cycles   = 0;
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      for (int c = 0; c < SLOT_CAUSES; c++) slot_count[sc][c] = 0;
    end
  end

  for (genvar sc = 0; sc < SUBCHANNELS; sc++) begin : g_slot
    longint col_at;
    longint wr_at;
    longint act_at  [4];
    longint now;

    initial begin
      now    = 0;
      col_at = -100;
      wr_at  = -100;
      for (int i = 0; i < 4; i++) act_at[i] = -100;
    end

    always @(posedge i_clk) begin
      logic [PART_ENTRIES-1:0] hits;
      bit                      elsewhere;
      bit                      waiting;
      slot_cause_e             cause;
      hits = tb_direct.u_dut.u_core.g_sc[sc].u_sched.rd_valid &
          tb_direct.u_dut.u_core.g_sc[sc].u_sched.rd_hit;
      elsewhere = 1'b0;
      waiting   = 1'b0;
      for (int q = 0; q < QUEUES; q++) begin
        if (tb_direct.u_dut.u_core.u_qos.head_valid[q] &&
            !tb_direct.u_dut.u_core.u_qos.req_valid[q] &&
            int'(tb_direct.u_dut.u_core.u_qos.park_ready[q] ?
                 tb_direct.u_dut.u_core.u_qos.park_sc[q] :
                 tb_direct.u_dut.u_core.u_qos.head_sc[q]) != sc) begin
          elsewhere = 1'b1;
        end
        if (tb_direct.u_dut.u_core.u_qos.req_valid[q] &&
            int'(tb_direct.u_dut.u_core.u_qos.req_sc[q]) == sc) begin
          waiting = 1'b1;
        end
      end

      if (tb_direct.u_dut.u_core.col_cmd[sc].valid || col_at == now - 1) begin
        cause = SLOT_BUSY;
      end else if (tb_direct.u_dut.u_core.g_sc[sc].u_sched.write_mode) begin
        cause = SLOT_WRITE_MODE;
      end else if (tb_direct.u_dut.u_core.g_sc[sc].u_sched.rd_valid == '0) begin
        if (!tb_direct.u_dut.u_core.u_qos.read_ok_bw[sc]) cause = SLOT_TRACKER_FULL;
        else if (waiting) cause = SLOT_NO_GRANT;
        else if (elsewhere) cause = SLOT_HEAD_ELSEWHERE;
        else cause = SLOT_NO_READ;
      end else if (tb_direct.u_dut.u_core.g_sc[sc].u_sched.rd_col_cand.valid) begin
        cause = SLOT_PICK;
      end else if (hits != '0) begin
        if (now - wr_at <= RECENT_WR) cause = SLOT_TURNAROUND;
        else if (now - act_at[0] <= RECENT_ACT) cause = SLOT_RCD;
        else cause = SLOT_COLUMN;
      end else if (tb_direct.u_dut.u_core.g_sc[sc].u_sched.i_ref_req.valid) begin
        cause = SLOT_REFRESH;
      end else if (now - act_at[3] <= RECENT_FAW) begin
        cause = SLOT_FAW;
      end else if (now - act_at[0] <= RECENT_RRD) begin
        cause = SLOT_RRD;
      end else if (now - act_at[0] <= RECENT_ACT) begin
        cause = SLOT_RCD;
      end else begin
        cause = SLOT_BANK_BUSY;
      end
      slot_now[sc] = cause;

      if (tb_direct.u_dut.u_core.col_cmd[sc].valid) begin
        col_at = now;
        if (tb_direct.u_dut.u_core.col_cmd[sc].is_write) wr_at = now;
      end
      if (tb_direct.u_dut.u_core.row_cmd[sc].valid &&
          tb_direct.u_dut.u_core.row_cmd[sc].cmd.cmd == CMD_ACT) begin
        act_at[3] = act_at[2];
        act_at[2] = act_at[1];
        act_at[1] = act_at[0];
        act_at[0] = now;
      end
      now++;
    end
  end

  function automatic void slot_report();
    if (slot_cycles == 0) begin
      $display("slot table: no core cycle counted");
      return;
    end
    $display("slot table: share of %0d core cycles per subchannel, by the first cause that holds",
             slot_cycles);
    $display("slot table: %-42s %8s %8s %8s %8s", "cause", "sc0", "sc1", "sc2", "sc3");
    for (int c = 0; c < SLOT_CAUSES; c++) begin
      $display("slot table: %-42s %7.2f%% %7.2f%% %7.2f%% %7.2f%%", SLOT_NAMES[c],
               100.0 * real'(slot_count[0][c]) / real'(slot_cycles),
               100.0 * real'(slot_count[1][c]) / real'(slot_cycles),
               100.0 * real'(slot_count[2][c]) / real'(slot_cycles),
               100.0 * real'(slot_count[3][c]) / real'(slot_cycles));
    end
  endfunction

  // Window of the test, else from the first column command of the run
  always @(negedge i_clk) begin
    if (epm_tb_pkg::probe_window && !window_open) begin
      window_used  = 1'b1;
      slot_started = 1'b1;
      slot_cycles  = 0;
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        for (int c = 0; c < SLOT_CAUSES; c++) slot_count[sc][c] = 0;
      end
    end
    if (!epm_tb_pkg::probe_window && window_open) begin
      slot_report();
      slot_reported = 1'b1;
    end
    window_open = epm_tb_pkg::probe_window;

    if ((window_open || (slot_on && !window_used)) && tb_direct.ctl.core_rst_n &&
        tb_direct.u_dut.u_core.o_enable) begin
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        if (tb_direct.u_dut.u_core.col_cmd[sc].valid) slot_started = 1'b1;
      end
      if (slot_started) begin
        slot_cycles++;
        for (int sc = 0; sc < SUBCHANNELS; sc++) slot_count[sc][slot_now[sc]]++;
      end
    end
  end

  final begin
    if (slot_on && !slot_reported) slot_report();
  end

endmodule
