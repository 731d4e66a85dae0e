// ============================================================================
// epm_sched.sv  Subchannel command scheduler
// ============================================================================

module epm_sched
  import epm_pkg::*;
  import epm_sched_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input epm_timing_t    i_timing,
    input epm_sched_cfg_t i_cfg,
    input logic           i_drain_writes,

    // Queue entries from the tracker
    input  epm_sched_alloc_t                    i_alloc,
    input  logic             [PART_ENTRIES-1:0] i_wr_blocked,
    output epm_col_issue_t                      o_col_issue,

    // Bank readiness for the next cycle
    input epm_bank_vec_t i_bank,
    input epm_rank_vec_t i_rank,

    // Refresh and firmware commands
    input  epm_ref_req_t  i_ref_req,
    input  logic          i_ref_keep,
    output logic          o_ref_done,
    output epm_lat_wait_t o_lat_wait,
    input  epm_fw_issue_t i_fw_issue,
    input  logic          i_fw_pause,
    output logic          o_fw_done,

    // Commands of this cycle, to the PHY interface and timing tracker
    output epm_sched_cmd_t o_col_cmd,
    output epm_sched_cmd_t o_row_cmd
);

  localparam int N = PART_ENTRIES;
  localparam int COUNT_W = ENTRY_W + 1;
  localparam int AGE_W = 12;

  // ---- Time ----
  logic [AGE_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // ---- Policy inputs ----
  // The page settings of the bundle are read by the timing tracker.
  /* verilator lint_off UNUSEDSIGNAL */
  epm_sched_cfg_t cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           release_drain_r;
  logic           drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r           <= '0;
      release_drain_r <= 1'b0;
    end else begin
      cfg_r           <= i_cfg;
      release_drain_r <= i_drain_writes;
    end
  end

  // ---- Firmware pause ----
  // Firmware commands go once two cycles have passed with host picks held,
  // so that no host command is left in the selection pipeline.
  logic pause_r;
  logic fw_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pause_r <= 1'b0;
    end else begin
      pause_r <= i_fw_pause;
    end
  end

  assign fw_go = i_fw_pause && pause_r;

  // ---- Queues ----
  logic          [             N-1:0]                rd_valid;
  logic          [             N-1:0]                rd_hit;
  logic          [             N-1:0]                rd_lat;
  logic          [             N-1:0]                rd_aged;
  logic          [             N-1:0]                rd_first;
  logic          [             N-1:0][BANK_ID_W-1:0] rd_bank_id;
  logic          [             N-1:0]                wr_valid;
  logic          [             N-1:0]                wr_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [             N-1:0]                wr_lat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [             N-1:0]                wr_aged;
  logic          [             N-1:0]                wr_first;
  logic          [             N-1:0][BANK_ID_W-1:0] wr_bank_id;
  epm_cand_t                                         rd_col_cand;
  epm_cand_t                                         rd_row_cand;
  epm_cand_t                                         wr_col_cand;
  epm_cand_t                                         wr_row_cand;
  logic          [         BANKS-1:0]                bank_hit_r;
  logic          [         BANKS-1:0]                bank_miss_r;
  logic          [         BANKS-1:0]                page_keep;
  logic          [         BANKS-1:0]                aged_hit_r;
  logic          [         BANKS-1:0]                lat_hit_r;
  logic          [         BANKS-1:0]                lat_claim_r;
  logic          [         BANKS-1:0]                aged_claim_r;
  logic                                              col_last;
  logic                                              act_seen;
  logic          [     BANK_ID_W-1:0]                act_bank;
  logic          [         ROW_W-1:0]                act_row;

  // ---- Bank holds ----
  logic          [         BANKS-1:0]                bank_hold;
  epm_bank_ref_t                                     last_row;
  epm_bank_ref_t                                     last_close;
  epm_bank_ref_t [      NEAR_ROW-1:0]                near_row;
  epm_bank_ref_t [      NEAR_COL-1:0]                near_col;

  assign near_col = {last_row, last_close};

  // ---- Bank views ----
  // The queues read a few bits per bank from the ready vector, and the slots
  // of their picked banks one cycle later. A new entry reads its bank here.
  epm_view_vec_t                  view;
  epm_slots_vec_t                 slots_r;
  epm_bank_view_t                 alloc_view;
  logic                           alloc_hit;
  logic           [BANK_ID_W-1:0] alloc_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_view
    assign view[b].rd_ok    = i_bank[b].rd_ok && !bank_hold[b];
    assign view[b].wr_ok    = i_bank[b].wr_ok && !bank_hold[b];
    assign view[b].act_ok   = i_bank[b].act_ok && !bank_hold[b];
    assign view[b].pre_ok   = i_bank[b].open && i_bank[b].pre_ok && !bank_hold[b];
    assign view[b].pre_free = !bank_hit_r[b];
    assign view[b].pre_aged = !aged_hit_r[b];
    assign view[b].pre_lat = !lat_hit_r[b];
    assign view[b].lat_claim = lat_claim_r[b];
    assign view[b].aged_claim = aged_claim_r[b];
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      slots_r[b].rd_slot  <= i_bank[b].rd_slot;
      slots_r[b].wr_slot  <= i_bank[b].wr_slot;
      slots_r[b].act_slot <= i_bank[b].act_slot;
      slots_r[b].pre_slot <= i_bank[b].pre_slot;
    end
  end

  assign alloc_bank = {i_alloc.dram.rank, i_alloc.dram.bg, i_alloc.dram.bank};
  assign alloc_view = view[alloc_bank];
  assign alloc_hit  = i_bank[alloc_bank].open && (i_bank[alloc_bank].row == i_alloc.dram.row);

  epm_sched_queue #(
      .IS_WRITE(1'b0),
      .OWN_ROW (2)
  ) u_rd_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (now_r),
      .i_age_cap      (cfg_r.rd_age_cap),
      .i_alloc        (i_alloc),
      .i_issue        (o_col_issue),
      .i_blocked      ('0),
      .i_view         (view),
      .i_alloc_view   (alloc_view),
      .i_alloc_hit    (alloc_hit),
      .i_act_seen     (act_seen),
      .i_act_bank     (act_bank),
      .i_act_row      (act_row),
      .i_slots        (slots_r),
      .i_bank         (i_bank),
      .i_near_row     (near_row),
      .i_near_col     (near_col),
      .i_ref_req      (i_ref_req),
      .i_pause        (i_fw_pause),
      .i_col_may_issue(!col_last),
      .i_drain        (1'b0),
      .i_keep         (page_keep),
      .o_valid        (rd_valid),
      .o_hit          (rd_hit),
      .o_lat          (rd_lat),
      .o_aged         (rd_aged),
      .o_first        (rd_first),
      .o_bank_id      (rd_bank_id),
      .o_col_cand     (rd_col_cand),
      .o_row_cand     (rd_row_cand)
  );

  epm_sched_queue #(
      .IS_WRITE(1'b1),
      .OWN_ROW (1)
  ) u_wr_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now          (now_r),
      .i_age_cap      (cfg_r.wr_age_cap),
      .i_alloc        (i_alloc),
      .i_issue        (o_col_issue),
      .i_blocked      (i_wr_blocked),
      .i_view         (view),
      .i_alloc_view   (alloc_view),
      .i_alloc_hit    (alloc_hit),
      .i_act_seen     (act_seen),
      .i_act_bank     (act_bank),
      .i_act_row      (act_row),
      .i_slots        (slots_r),
      .i_bank         (i_bank),
      .i_near_row     (near_row),
      .i_near_col     (near_col),
      .i_ref_req      (i_ref_req),
      .i_pause        (i_fw_pause),
      .i_col_may_issue(!col_last),
      .i_drain        (drain),
      .i_keep         (page_keep),
      .o_valid        (wr_valid),
      .o_hit          (wr_hit),
      .o_lat          (wr_lat),
      .o_aged         (wr_aged),
      .o_first        (wr_first),
      .o_bank_id      (wr_bank_id),
      .o_col_cand     (wr_col_cand),
      .o_row_cand     (wr_row_cand)
  );

  // ---- Entry banks ----
  logic [N-1:0][BANKS-1:0] rd_bank_bits;
  logic [N-1:0][BANKS-1:0] wr_bank_bits;

  for (genvar e = 0; e < N; e++) begin : g_bank_bits
    assign rd_bank_bits[e] = epm_bank_decode(rd_bank_id[e]);
    assign wr_bank_bits[e] = epm_bank_decode(wr_bank_id[e]);
  end

  // ---- Pending row hits and misses ----
  // A bank with a queued hit keeps its row against conflicts and the page
  // timer, and against misses of a lower rank. The vectors trail the
  // entries by a cycle. Write hits keep their rows in write mode only,
  // because in read mode they cannot issue and would hold a read's bank
  // for as long as reads are queued.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_hit_r  <= '0;
      bank_miss_r <= '0;
      aged_hit_r  <= '0;
      lat_hit_r   <= '0;
    end else begin
      logic [BANKS-1:0] any;
      logic [BANKS-1:0] miss_any;
      logic [BANKS-1:0] aged_any;
      logic [BANKS-1:0] lat_any;
      any      = '0;
      miss_any = '0;
      aged_any = '0;
      lat_any  = '0;
      for (int e = 0; e < N; e++) begin
        any      = any | ((rd_valid[e] && rd_hit[e]) ? rd_bank_bits[e] : '0);
        any      = any | ((wr_valid[e] && wr_hit[e] && drain) ? wr_bank_bits[e] : '0);
        miss_any = miss_any | ((rd_valid[e] && !rd_hit[e]) ? rd_bank_bits[e] : '0);
        miss_any = miss_any | ((wr_valid[e] && !wr_hit[e]) ? wr_bank_bits[e] : '0);
        if (rd_valid[e] && rd_hit[e] && (rd_lat[e] || rd_first[e])) aged_any[rd_bank_id[e]] = 1'b1;
        if (wr_valid[e] && wr_hit[e] && wr_first[e] && !i_wr_blocked[e]) begin
          aged_any[wr_bank_id[e]] = 1'b1;
        end
        if (rd_valid[e] && rd_hit[e] && rd_lat[e]) lat_any[rd_bank_id[e]] = 1'b1;
      end
      bank_hit_r  <= any;
      bank_miss_r <= miss_any;
      aged_hit_r  <= aged_any;
      lat_hit_r   <= lat_any;
    end
  end

  // ---- Page keep ----
  // A lone column command leaves its row open when the bank's timeout is
  // above PAGE_MIN and no queued request misses the row.
  for (genvar b = 0; b < BANKS; b++) begin : g_keep
    assign page_keep[b] = i_bank[b].page_keep && !bank_miss_r[b];
  end

  // ---- Bank claims ----
  // A miss that must not wait behind a row-hit stream claims its bank, and
  // hits of a lower rank stop there, so that the row can close. Hits of the
  // same rank still go, so two claims on one bank cannot hold each other off.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_claim_r  <= '0;
      aged_claim_r <= '0;
    end else begin
      logic [BANKS-1:0] lat_any;
      logic [BANKS-1:0] aged_any;
      lat_any  = '0;
      aged_any = '0;
      for (int e = 0; e < N; e++) begin
        if (rd_valid[e] && !rd_hit[e] && rd_lat[e]) lat_any[rd_bank_id[e]] = 1'b1;
        if (rd_valid[e] && !rd_hit[e] && rd_aged[e]) aged_any[rd_bank_id[e]] = 1'b1;
        if (wr_valid[e] && !wr_hit[e] && !i_wr_blocked[e] && (wr_aged[e] || drain)) begin
          aged_any[wr_bank_id[e]] = 1'b1;
        end
      end
      lat_claim_r  <= lat_any;
      aged_claim_r <= aged_any;
    end
  end

  // ---- Auto-precharge ----
  // A column command closes its row unless another queued entry hits it or
  // its bank keeps the row for the next request.
  logic rd_col_shared;
  logic wr_col_shared;

  always_comb begin
    logic [BANK_ID_W-1:0] rd_target;
    logic [BANK_ID_W-1:0] wr_target;
    rd_target     = {rd_col_cand.cmd.rank, rd_col_cand.cmd.bg, rd_col_cand.cmd.bank};
    wr_target     = {wr_col_cand.cmd.rank, wr_col_cand.cmd.bg, wr_col_cand.cmd.bank};
    rd_col_shared = rd_col_cand.keep;
    wr_col_shared = wr_col_cand.keep;
    for (int e = 0; e < N; e++) begin
      if (rd_valid[e] && rd_hit[e] && (rd_bank_id[e] == rd_target) &&
          (rd_col_cand.index != ENTRY_W'(e))) begin
        rd_col_shared = 1'b1;
      end
      if (wr_valid[e] && wr_hit[e] && (wr_bank_id[e] == rd_target)) rd_col_shared = 1'b1;
      if (rd_valid[e] && rd_hit[e] && (rd_bank_id[e] == wr_target)) wr_col_shared = 1'b1;
      if (wr_valid[e] && wr_hit[e] && (wr_bank_id[e] == wr_target) &&
          (wr_col_cand.index != ENTRY_W'(e))) begin
        wr_col_shared = 1'b1;
      end
    end
  end

  // ---- Queue summaries ----
  // Writes held by a hazard wait for a read or an older write of their line,
  // so they neither count toward the watermarks nor keep the bus in write mode.
  logic [COUNT_W-1:0] wr_free_count_r;
  logic               wr_aged_r;
  logic               rd_any_r;
  logic               rd_lat_r;
  logic               rd_aged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_free_count_r <= '0;
      wr_aged_r       <= 1'b0;
      rd_any_r        <= 1'b0;
      rd_lat_r        <= 1'b0;
      rd_aged_r       <= 1'b0;
    end else begin
      wr_free_count_r <= COUNT_W'($countones(wr_valid & ~i_wr_blocked));
      wr_aged_r       <= (wr_valid & wr_aged & ~i_wr_blocked) != '0;
      rd_any_r        <= rd_valid != '0;
      rd_lat_r        <= (rd_valid & rd_lat) != '0;
      rd_aged_r       <= (rd_valid & rd_aged) != '0;
    end
  end

  // ---- Bus direction ----
  logic wr_issue;
  logic rd_issue;
  logic write_mode;

  assign wr_issue = o_col_issue.valid && o_col_issue.is_write;
  assign rd_issue = o_col_issue.valid && !o_col_issue.is_write;

  epm_sched_dir #(
      .COUNT_W(COUNT_W)
  ) u_dir (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_high      (cfg_r.wr_high),
      .i_wr_low       (cfg_r.wr_low),
      .i_wr_free_count(wr_free_count_r),
      .i_wr_aged      (wr_aged_r),
      .i_release_drain(release_drain_r),
      .i_rd_any       (rd_any_r),
      .i_rd_lat       (rd_lat_r),
      .i_rd_aged      (rd_aged_r),
      .i_rd_issue     (rd_issue),
      .i_wr_issue     (wr_issue),
      .o_write_mode   (write_mode)
  );

  // Writes of the mode count as aged for the claims on their banks.
  assign drain = write_mode;

  // ---- Latency-class reads waiting ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lat_wait <= '0;
    end else begin
      epm_lat_wait_t waiting;
      waiting = '0;
      for (int e = 0; e < N; e++) begin
        if (rd_valid[e] && rd_lat[e] &&
            !(o_col_issue.valid && !o_col_issue.is_write && o_col_issue.index == ENTRY_W'(e))) begin
          waiting[{rd_bank_id[e][BANK_ID_W-1], rd_bank_id[e][BANK_W-1:0]}] = 1'b1;
        end
      end
      if (i_alloc.valid && !i_alloc.is_write && (i_alloc.cls == CLASS_LAT)) begin
        waiting[{i_alloc.dram.rank, i_alloc.dram.bank}] = 1'b1;
      end
      o_lat_wait <= waiting;
    end
  end

  // ---- Page close ----
  logic         [    BANKS-1:0] close_rdy_r;
  logic         [    BANKS-1:0] close_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    BANKS-1:0] close_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [BANK_ID_W-1:0] close_index;
  logic                         close_found;
  epm_cand_t                    page_cand;
  epm_special_t                 special_cand;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_rdy_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        close_rdy_r[b] <= i_bank[b].open && i_bank[b].page_expired && i_bank[b].pre_ok;
      end
    end
  end

  // The expiry reaches close_rdy_r four cycles after a command to its bank.
  // Banks with a command since then, or a candidate that may issue one now,
  // are left out, because a PRE picked for them would fail against the
  // history and take the cycle of another bank's timer PRE.
  logic [BANKS-1:0] recent_banks;
  logic [BANKS-1:0] close_block;

  always_comb begin
    close_block = recent_banks;
    close_block = close_block | epm_bank_touch(rd_col_cand.valid, rd_col_cand.cmd);
    close_block = close_block | epm_bank_touch(wr_col_cand.valid, wr_col_cand.cmd);
    close_block = close_block | epm_bank_touch(rd_row_cand.valid, rd_row_cand.cmd);
    close_block = close_block | epm_bank_touch(wr_row_cand.valid, wr_row_cand.cmd);
    close_block = close_block | epm_bank_touch(page_cand.valid, page_cand.cmd);
    close_block = close_block | epm_bank_touch(special_cand.valid, special_cand.cmd);
  end

  assign close_req = close_rdy_r & ~bank_hit_r & ~close_block;

  epm_pick_first #(
      .N(BANKS)
  ) u_close_pick (
      .i_req  (close_req),
      .o_grant(close_grant),
      .o_index(close_index),
      .o_valid(close_found)
  );

  epm_cand_t page_nxt;

  always_comb begin
    page_nxt          = '0;
    page_nxt.valid    = close_found;
    page_nxt.slot     = {1'b0, slots_r[close_index].pre_slot};
    page_nxt.cmd.cmd  = CMD_PRE;
    page_nxt.cmd.rank = close_index[BANK_ID_W-1];
    page_nxt.cmd.bg   = close_index[BANK_W+:BG_W];
    page_nxt.cmd.bank = close_index[BANK_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_cand <= '0;
    end else begin
      page_cand <= page_nxt;
    end
  end

  // Row candidates now in the final stage may take their banks this cycle.
  // Each queue's own candidate sits at OWN_ROW of its instance.
  assign near_row = {
    last_row,
    last_close,
    epm_bank_ref(rd_row_cand.valid, rd_row_cand.cmd),
    epm_bank_ref(wr_row_cand.valid, wr_row_cand.cmd),
    epm_bank_ref(page_cand.valid, page_cand.cmd)
  };

  // ---- Refresh and firmware ----

  epm_sched_special u_special (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_bank    (i_bank),
      .i_rank    (i_rank),
      .i_ref_req (i_ref_req),
      .i_lat_wait(o_lat_wait),
      .i_fw_issue(i_fw_issue),
      .i_fw_go   (fw_go),
      .o_cand    (special_cand)
  );

  // ---- Final pick ----
  epm_sched_issue u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_timing       (i_timing),
      .i_rd_col       (rd_col_cand),
      .i_wr_col       (wr_col_cand),
      .i_rd_row       (rd_row_cand),
      .i_wr_row       (wr_row_cand),
      .i_page_row     (page_cand),
      .i_special      (special_cand),
      .i_write_mode   (write_mode),
      .i_rd_col_shared(rd_col_shared),
      .i_wr_col_shared(wr_col_shared),
      .i_ref_req      (i_ref_req),
      .i_ref_keep     (i_ref_keep),
      .i_lat_wait     (o_lat_wait),
      .i_fw_valid     (i_fw_issue.valid),
      .o_col_cmd      (o_col_cmd),
      .o_row_cmd      (o_row_cmd),
      .o_ref_done     (o_ref_done),
      .o_fw_done      (o_fw_done),
      .o_col_last     (col_last),
      .o_hold         (bank_hold),
      .o_last_row     (last_row),
      .o_last_close   (last_close),
      .o_recent       (recent_banks),
      .o_act_seen     (act_seen),
      .o_act_bank     (act_bank),
      .o_act_row      (act_row)
  );

  assign o_col_issue.valid    = o_col_cmd.valid;
  assign o_col_issue.is_write = o_col_cmd.is_write;
  assign o_col_issue.index    = o_col_cmd.index;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_read_mode_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_mode |-> !wr_issue)
  else $error("epm_sched: WR issued in read mode");

  a_write_mode_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_mode |-> !rd_issue)
  else $error("epm_sched: RD issued in write mode");

  a_alloc_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc.valid |-> !$isunknown(i_alloc))
  else $error("epm_sched: allocate with unknown fields");

  a_host_paused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pause_r && i_fw_pause |->
    !o_col_cmd.valid && !(o_row_cmd.valid && o_row_cmd.cmd.cmd inside {CMD_ACT}))
  else $error("epm_sched: host command issued during a firmware pause");

  a_row_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row_cmd.valid |->
    o_row_cmd.cmd.cmd != CMD_NOP && !epm_is_col(
      o_row_cmd.cmd.cmd
  ))
  else $error("epm_sched: row port carries a column command or NOP");
`endif

endmodule
