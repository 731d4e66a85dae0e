// ============================================================================
// tb_epm_tracker.sv  Transaction tracker unit testbench
// ============================================================================

module tb_epm_tracker;
  import epm_pkg::*;
  import epm_tb_util_pkg::*;

  localparam int NLANES = 4;
  localparam int SC = SUBCHANNELS;
  localparam int ENTRIES = PART_ENTRIES;
  localparam int RANDOM_CYCLES = 40000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int STALL_LIMIT = 3000;

  // ---- Extents used by the test ----
  localparam int HOST_EXTENT = 10;  // host h owns extent 10 + h
  localparam int CLEAR_EXTENT = 20;  // owned by host 0, Clearing in slot 0
  localparam int FREE_EXTENT = 30;
  localparam int DRAIN_EXTENT = 31;
  localparam int LINES_PER_SC = 4;
  localparam int CLEAR_LINES_PER_SC = 8;

  // ---- Clock and reset ----
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ---- Random source and watchdog ----
  epm_rng rng;

  initial watchdog("tb_epm_tracker", 64'(RANDOM_CYCLES + DRAIN_LIMIT + 10000) * 10);

  // ---- DUT ----
  logic             [            1:0]              adm_valid;
  epm_dec_req_t     [            1:0]              adm_req;
  epm_line_t        [            1:0]              adm_data;
  epm_short_rsp_t   [            1:0]              adm_rsp;
  logic                                            clr_admitted;
  epm_extent_t      [    EXTENTS-1:0]              extents;
  epm_ext_update_t                                 ext_update;
  logic             [CLEAR_SLOTS-1:0]              clear_active;
  epm_extent_id_t   [CLEAR_SLOTS-1:0]              clear_extent;
  epm_clear_map_t   [CLEAR_SLOTS-1:0]              clear_map;
  logic                                            epoch;
  logic             [            1:0]              epoch_idle;
  logic             [     NLANES-1:0]              lane_gen;
  logic             [     NLANES-1:0]              lane_old_busy;
  logic             [         SC-1:0][  ENTRY_W:0] free_read;
  logic             [         SC-1:0][  ENTRY_W:0] free_write;
  epm_retire_evt_t  [            5:0]              retire;
  epm_sched_alloc_t [         SC-1:0]              sched_alloc;
  logic             [         SC-1:0][ENTRIES-1:0] wr_blocked;
  epm_col_issue_t   [         SC-1:0]              col_issue;
  epm_wb_write_t    [         SC-1:0]              wb_write;
  epm_local_rd_t    [         SC-1:0]              local_rd;
  epm_slot_evt_t    [         SC-1:0]              fwd_done;
  epm_slot_evt_t    [         SC-1:0]              wr_data_done;
  epm_slot_evt_t    [         SC-1:0]              dp_line_next;
  logic             [         SC-1:0]              dp_line_valid;
  epm_dp_line_t     [         SC-1:0]              dp_line;
  logic             [         SC-1:0]              dp_line_ready;
  logic             [     NLANES-1:0]              line_valid;
  epm_line_rsp_t    [     NLANES-1:0]              line;
  logic             [     NLANES-1:0]              line_ready;
  epm_scrub_line_t                                 scrub_line;
  epm_err_report_t  [            1:0]              err_report;

  epm_tracker #(
      .NLANES(NLANES)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_adm_valid    (adm_valid),
      .i_adm_req      (adm_req),
      .i_adm_data     (adm_data),
      .o_adm_rsp      (adm_rsp),
      .o_clr_admitted (clr_admitted),
      .i_extents      (extents),
      .i_update       (ext_update),
      .i_clear_active (clear_active),
      .i_clear_extent (clear_extent),
      .i_clear_map    (clear_map),
      .i_epoch        (epoch),
      .o_epoch_idle   (epoch_idle),
      .i_lane_gen     (lane_gen),
      .o_lane_old_busy(lane_old_busy),
      .o_free_read    (free_read),
      .o_free_write   (free_write),
      .o_retire       (retire),
      .o_sched_alloc  (sched_alloc),
      .o_wr_blocked   (wr_blocked),
      .i_col_issue    (col_issue),
      .o_wb_write     (wb_write),
      .o_local_rd     (local_rd),
      .i_fwd_done     (fwd_done),
      .i_wr_data_done (wr_data_done),
      .i_dp_line_next (dp_line_next),
      .i_dp_line_valid(dp_line_valid),
      .i_dp_line      (dp_line),
      .o_dp_line_ready(dp_line_ready),
      .o_line_valid   (line_valid),
      .o_line         (line),
      .i_line_ready   (line_ready),
      .o_scrub_line   (scrub_line),
      .o_err_report   (err_report)
  );

  // ---- Test state ----
  int unsigned cycle = 0;
  int unsigned last_progress = 0;
  bit traffic_on = 1'b0;

  // Reference memory, every write applied in admission order, and the DRAM
  epm_line_t ref_mem[bit [30:0]];
  epm_line_t dram_mem[bit [30:0]];

  // Lines of the test, by subchannel
  epm_dec_req_t host_lines[NLANES][SC][$];
  epm_dec_req_t clear_lines[SC][$];
  epm_dec_req_t bad_lines[SC][$];
  bit clear_sent[SC][CLEAR_LINES_PER_SC];

  // Read entries as the testbench sees them
  bit rd_live[SC][ENTRIES];
  bit rd_scrub[SC][ENTRIES];
  bit rd_abandoned[SC][ENTRIES];
  bit rd_needs_rd[SC][ENTRIES];
  bit rd_epoch[SC][ENTRIES];
  int rd_lane[SC][ENTRIES];
  int rd_tag[SC][ENTRIES];
  epm_line_t rd_expect[SC][ENTRIES];
  bit [30:0] rd_key[SC][ENTRIES];
  int rd_count[SC];

  // Write entries and the write buffer
  bit wr_live[SC][ENTRIES];
  bit wr_old[SC][ENTRIES];
  int wr_lane[SC][ENTRIES];
  bit wr_issued[SC][ENTRIES];
  bit wr_done[SC][ENTRIES];
  int wr_pins[SC][ENTRIES];
  bit wr_epoch[SC][ENTRIES];
  int wr_waits_for[SC][ENTRIES];
  bit wr_war[SC][ENTRIES][ENTRIES];
  bit [30:0] wr_key[SC][ENTRIES];
  epm_line_t wbuf[SC][ENTRIES];
  int wr_count[SC];
  int youngest_write[bit [30:0]];

  // Host tags: 0 free, 1 in flight, 2 abandoned by a lane reset
  int tag_state[NLANES][TAGS];
  bit lane_flushing[NLANES];
  int lane_flush_age[NLANES];
  int lane_resets;

  // Scheduler and the behavioural data path
  int sched_reads[SC][$];
  int sched_writes[SC][$];
  int sched_stall[SC];
  bit sched_hold[SC];
  int last_line_due[SC];
  int last_done_due[SC];
  int done_due[SC][$];
  int done_index[SC][$];
  int line_due[SC][$];
  int line_index[SC][$];
  epm_line_t line_data[SC][$];
  int local_due[SC][$];
  epm_local_rd_t local_req[SC][$];
  // Requests dropped by the recheck hold their entry for one cycle
  int flip_rejects = 0;
  int rd_dropped[SC];
  int wr_dropped[SC];
  // Freed and dropped write entries reach the free count a cycle later still
  int wr_freed_last[SC];
  int wr_dropped_last[SC];

  int ready_index[SC][$];
  epm_line_t ready_data[SC][$];

  // Data path output register. The next line's index is offered a cycle
  // ahead, and one line in eight comes a cycle late, as a corrected line does,
  // with no index offered in between.
  bit out_valid[SC];
  int out_index[SC];
  epm_line_t out_data[SC];
  bit late_wait[SC];
  int late_index[SC];
  epm_line_t late_data[SC];
  int late_lines = 0;

  // Expectations for registered outputs
  epm_short_rsp_t [1:0] rsp_expect;
  bit [1:0] rsp_expect_gen;
  epm_haddr_t haddr_expect[2];
  epm_haddr_t haddr_of[bit [30:0]];
  epm_retire_evt_t [1:0] reject_expect;
  epm_retire_evt_t [SC-1:0] drop_expect;
  bit clr_expect;
  bit local_expect[SC];
  bit local_expect_zero[SC];
  int local_expect_write[SC];
  int local_expect_lane[SC];
  int local_expect_tag[SC];
  bit local_expect_scrub[SC];
  bit local_expect_epoch[SC];
  epm_line_t local_expect_data[SC];
  bit [30:0] local_expect_key[SC];
  bit [1:0] idle_expect;
  bit [1:0] busy_expect;

  // Patrol scrub
  bit scrub_open;
  bit scrub_wb_pending;
  int scrub_wb_due;
  bit [30:0] scrub_key;
  bit scrub_written;
  epm_dec_req_t scrub_req;
  epm_line_t scrub_value;

  // Directed sequence
  int directed_step;
  int directed_wait;
  epm_dec_req_t directed_line;
  int directed_first_write;
  int directed_second_write;
  int directed_forwards_before;

  // Same-cycle cases after the sequence
  typedef enum int {
    CASE_ISSUE,
    CASE_SCRUB,
    CASE_REJECT,
    CASE_DONE
  } hazard_case_e;

  hazard_case_e hazard_case;
  int hazard_step;
  int hazard_wait;
  int hazard_offset;
  int hazard_sent;
  int hazard_read_index;
  int hazard_rd_due;
  int hazard_rd_seen;
  int hazard_alloc_seen;
  int hazard_dropped_before;
  int hazard_runs[CASE_DONE];
  bit hazard_watch;
  epm_dec_req_t hazard_line;
  int forced_read[SC];

  // Clear of region 2
  int clear_stage;
  int clear_writes_pending;
  int clear_admits_seen;

  // Counters
  int reads_admitted, writes_admitted, rejects, zero_fills, forwards, drops;
  int scrub_reads, scrub_writebacks, scrub_wb_dropped, clears_admitted;
  int lines_delivered, blocked_checks, epoch_flips;
  int live_epoch[2];

  // ---- Helpers ----
  function automatic bit [30:0] key_of(epm_dec_req_t req);
    return {req.sc, req.dram};
  endfunction

  function automatic epm_line_t random_line();
    epm_line_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      value[w*32+:32] = rng.next();
    end
    return value;
  endfunction

  // Device line address to the request fields, following the address map
  function automatic epm_dec_req_t make_line(int extent, int region, int sc, int col_high,
                                             int in_granule);
    logic [36:0] byte_addr;
    epm_dec_req_t req;
    byte_addr        = '0;
    byte_addr[36:28] = 9'(extent);
    byte_addr[27:16] = 12'(region);
    byte_addr[15:13] = 3'(col_high);
    byte_addr[9:8]   = 2'(sc);
    byte_addr[7:6]   = 2'(in_granule);
    req              = '0;
    req.sc           = byte_addr[9:8];
    req.dram.col     = {byte_addr[16:13], byte_addr[7:6]};
    req.dram.bank    = byte_addr[18:17] ^ byte_addr[21:20];
    req.dram.bg      = byte_addr[12:10] ^ byte_addr[24:22];
    req.dram.rank    = byte_addr[19];
    req.dram.row     = byte_addr[36:20];
    req.extent       = byte_addr[36:28];
    req.region       = byte_addr[27:16];
    // The high host address bits are any value fixed per line
    req.haddr_high   = HOST_EXT_W'({req.sc, req.dram} * 32'h9E37_79B1 >> 5);
    haddr_of[key_of(req)] = {req.haddr_high, byte_addr[27:6]};
    return req;
  endfunction

  function automatic bit region_cleared(int region);
    return clear_map[0][region];
  endfunction

  function automatic bit zero_region(epm_dec_req_t req);
    bit completing;
    completing = ext_update.map_set && (ext_update.map_set_slot == '0) &&
        (ext_update.map_set_region == req.region);
    return clear_active[0] && (req.extent == clear_extent[0]) && !clear_map[0][req.region] &&
        !completing;
  endfunction

  function automatic int free_tag(int lane);
    int start;
    start = rng.below(TAGS);
    for (int i = 0; i < TAGS; i++) begin
      if (tag_state[lane][(start+i)%TAGS] == 0) begin
        return (start + i) % TAGS;
      end
    end
    return -1;
  endfunction

  task automatic fail(string message);
    $display("cycle %0d: %s", cycle, message);
    $fatal(1, "tb_epm_tracker: check failed");
  endtask

  // ---- Setup ----
  task automatic setup_lines();
    for (int sc = 0; sc < SC; sc++) begin
      for (int host = 0; host < NLANES; host++) begin
        for (int i = 0; i < LINES_PER_SC; i++) begin
          host_lines[host][sc].push_back(make_line(HOST_EXTENT + host, 0, sc, i / 2, i % 2));
        end
      end
      for (int region = 0; region < 4; region++) begin
        for (int i = 0; i < CLEAR_LINES_PER_SC / 4; i++) begin
          clear_lines[sc].push_back(make_line(CLEAR_EXTENT, region, sc, 0, i));
        end
      end
      bad_lines[sc].push_back(make_line(FREE_EXTENT, rng.below(4096), sc, rng.below(16), 0));
      bad_lines[sc].push_back(make_line(DRAIN_EXTENT, rng.below(4096), sc, 0, 1));
      // Another host's extent, used by a host that does not own it
      bad_lines[sc].push_back(make_line(HOST_EXTENT + 3, 0, sc, 1, 1));
    end

    // Initial DRAM holds old data; uncleared regions must still read as zeros
    for (int sc = 0; sc < SC; sc++) begin
      for (int host = 0; host < NLANES; host++) begin
        foreach (host_lines[host][sc][i]) begin
          dram_mem[key_of(host_lines[host][sc][i])] = random_line();
          ref_mem[key_of(host_lines[host][sc][i])]  = dram_mem[key_of(host_lines[host][sc][i])];
        end
      end
      foreach (clear_lines[sc][i]) begin
        dram_mem[key_of(clear_lines[sc][i])] = random_line();
        ref_mem[key_of(clear_lines[sc][i])] = region_cleared(int'(clear_lines[sc][i].region)) ?
            dram_mem[key_of(clear_lines[sc][i])] : '0;
      end
    end
  endtask

  // ---- Request builder ----
  function automatic epm_dec_req_t host_request(int lane, bit is_write, bit bad, int sc);
    epm_dec_req_t req;
    epm_dec_req_t candidates[$];

    if (bad) begin
      req = bad_lines[sc][rng.below(bad_lines[sc].size())];
      if (req.extent == 9'(HOST_EXTENT + 3) && lane == 3) begin
        req = bad_lines[sc][0];
      end
    end else begin
      candidates = host_lines[lane][sc];
      if (lane == 0) begin
        foreach (clear_lines[sc][i]) begin
          // Writes to an uncleared region are held back in QoS, never sent here
          if (!is_write || !zero_region(clear_lines[sc][i])) begin
            candidates.push_back(clear_lines[sc][i]);
          end
        end
      end
      req = candidates[rng.below(candidates.size())];
    end
    req.source    = SRC_HOST;
    req.is_write  = is_write;
    req.cls       = (rng.below(4) == 0) ? CLASS_LAT : CLASS_BW;
    req.lane      = epm_lane_t'(lane);
    req.host      = epm_host_t'(lane);
    req.uncleared = zero_region(req);
    return req;
  endfunction

  // ---- Stage B driver ----
  // Plays the QoS unit: at most two grants a cycle to different subchannels,
  // and only where the tracker reports a free entry.
  bit [SC-1:0] sc_used;

  task automatic drive_grant(int k, epm_dec_req_t req, epm_line_t data);
    adm_valid[k]    = 1'b1;
    adm_req[k]      = req;
    adm_data[k]     = data;
    sc_used[req.sc] = 1'b1;
  endtask

  function automatic bit entry_free(int sc, bit is_write);
    return is_write ? (free_write[sc] != 0) : (free_read[sc] != 0);
  endfunction

  task automatic drive_random_grants(bit drain);
    bit scrub_driven;
    scrub_driven = 1'b0;
    for (int k = 0; k < 2; k++) begin
      int           sc;
      int           lane;
      int           tag;
      bit           is_write;
      bit           bad;
      epm_dec_req_t req;

      if (rng.below(100) >= 75) continue;
      sc = rng.below(SC);
      if (sc_used[sc]) continue;

      // Only a pending scrub write-back goes out during the final drain
      if (drain) begin
        if (scrub_wb_pending && k == 0 && entry_free(int'(scrub_req.sc), 1'b1)) begin
          req              = scrub_req;
          req.source       = SRC_SCRUB;
          req.is_write     = 1'b1;
          scrub_wb_pending = 1'b0;
          drive_grant(k, req, scrub_value);
        end
        continue;
      end

      // Zero writes of the region being cleared
      if (clear_stage == 1 && k == 0 && rng.below(4) == 0 && entry_free(sc, 1'b1)) begin
        for (int i = 0; i < CLEAR_LINES_PER_SC; i++) begin
          if (clear_lines[sc][i].region == 12'd2 && !clear_sent[sc][i]) begin
            req               = clear_lines[sc][i];
            req.source        = SRC_CLEAR;
            req.is_write      = 1'b1;
            req.cls           = CLASS_BW;
            clear_sent[sc][i] = 1'b1;
            clear_writes_pending--;
            drive_grant(k, req, '0);
            break;
          end
        end
        if (adm_valid[k]) continue;
      end

      // Patrol scrub read, one line at a time, and its write-back
      if (!scrub_open && !scrub_wb_pending && !scrub_driven && rng.below(100) == 0 && entry_free(
              sc, 1'b0
          )) begin
        scrub_driven = 1'b1;
        req          = host_lines[rng.below(NLANES)][sc][rng.below(LINES_PER_SC)];
        req.source   = SRC_SCRUB;
        req.is_write = 1'b0;
        req.cls      = CLASS_BW;
        drive_grant(k, req, '0);
        continue;
      end
      if (scrub_wb_pending && !scrub_driven && int'(cycle) >= scrub_wb_due &&
          int'(scrub_req.sc) == sc && entry_free(
              sc, 1'b1
          )) begin
        scrub_driven     = 1'b1;
        req              = scrub_req;
        req.source       = SRC_SCRUB;
        req.is_write     = 1'b1;
        scrub_wb_pending = 1'b0;
        drive_grant(k, req, scrub_value);
        continue;
      end

      lane = rng.below(NLANES);
      if (lane_flushing[lane]) continue;
      tag = free_tag(lane);
      if (tag < 0) continue;
      is_write = (rng.below(100) < 40);
      bad      = (rng.below(100) < 3);
      if (!entry_free(sc, is_write)) continue;
      req                  = host_request(lane, is_write, bad, sc);
      req.tag              = epm_tag_t'(tag);
      tag_state[lane][tag] = 1;
      drive_grant(k, req, random_line());
    end
  endtask

  // ---- Directed sequence ----
  // Write, read, write to one line with the scheduler of that subchannel held.
  // The read is forwarded from the first write, and the second write waits for
  // the first write only, never for the forwarded read.
  task automatic drive_directed();
    epm_dec_req_t req;
    int           tag;

    case (directed_step)
      0: begin
        directed_line = host_lines[1][2][0];
        sched_hold[2] = 1'b1;
        directed_forwards_before = forwards;
        directed_first_write = -1;
        directed_step++;
      end
      1, 2, 3: begin
        tag               = free_tag(1);
        req               = directed_line;
        req.source        = SRC_HOST;
        req.is_write      = (directed_step != 2);
        req.cls           = CLASS_BW;
        req.lane          = 2'd1;
        req.host          = 4'd1;
        req.tag           = epm_tag_t'(tag);
        tag_state[1][tag] = 1;
        drive_grant(0, req, random_line());
        directed_step++;
      end
      4: begin
        directed_wait++;
        if (directed_wait == 30) begin
          if (forwards != directed_forwards_before + 1) begin
            fail("directed read was not forwarded from the first write");
          end
          if (!wr_blocked[2][directed_second_write] || wr_blocked[2][directed_first_write]) begin
            fail("directed writes: the second must wait for the first, the first must be free");
          end
          sched_hold[2] = 1'b0;
          directed_wait = 0;
          directed_step++;
        end
      end
      5: begin
        directed_wait++;
        if (rd_count[2] == 0 && wr_count[2] == 0) begin
          directed_step++;
        end else if (directed_wait > 500) begin
          fail("write, read, write sequence did not drain (hang)");
        end
      end
      default: ;
    endcase
  endtask

  // ---- Same-cycle cases ----
  // A write allocated in the cycle an older read of its line issues its RD,
  // and a cycle either side. A scrub write-back in stage B one to three
  // cycles after a host write to its line. Rejects and dropped write-backs
  // in stage B followed by a full partition of admissions.
  localparam int HAZARD_LIMIT = 2000;
  localparam int ISSUE_SC = 1;
  localparam int SCRUB_SC = 0;
  localparam int REJECT_SC = 3;
  localparam int REJECTS = 50;
  localparam int ISSUE_FIRST_OFFSET = -1;
  localparam int ISSUE_LAST_OFFSET = 2;
  localparam int SCRUB_FIRST_GAP = 1;
  localparam int SCRUB_LAST_GAP = 3;

  function automatic bit partition_idle(int sc);
    return rd_count[sc] == 0 && wr_count[sc] == 0 && held.size() == 0 && adm_valid == '0 &&
        !local_expect[sc] && local_due[sc].size() == 0;
  endfunction

  task automatic send_host(int k, int lane, epm_dec_req_t line_req, bit is_write, bit stale);
    epm_dec_req_t req;
    int           tag;
    tag = free_tag(lane);
    if (tag < 0) fail("no free tag for a directed request");
    req                  = line_req;
    req.source           = SRC_HOST;
    req.is_write         = is_write;
    req.stale            = stale;
    req.cls              = CLASS_BW;
    req.lane             = epm_lane_t'(lane);
    req.host             = epm_host_t'(lane);
    req.tag              = epm_tag_t'(tag);
    req.uncleared        = 1'b0;
    tag_state[lane][tag] = 1;
    drive_grant(k, req, random_line());
  endtask

  task automatic send_scrub(epm_dec_req_t line_req, bit is_write, epm_line_t data);
    epm_dec_req_t req;
    req          = line_req;
    req.source   = SRC_SCRUB;
    req.is_write = is_write;
    req.cls      = CLASS_BW;
    drive_grant(0, req, data);
  endtask

  task automatic hazard_timeout(string what);
    hazard_wait++;
    if (hazard_wait > HAZARD_LIMIT) begin
      fail($sformatf("%s did not drain within %0d cycles (hang)", what, HAZARD_LIMIT));
    end
  endtask

  task automatic next_case(hazard_case_e next);
    hazard_case = next;
    hazard_step = 0;
    hazard_wait = 0;
    hazard_sent = 0;
  endtask

  task automatic drive_issue_case();
    case (hazard_step)
      // Read R of the line, held in the queue
      0: begin
        if (!partition_idle(ISSUE_SC)) return;
        hazard_line          = host_lines[1][ISSUE_SC][0];
        sched_hold[ISSUE_SC] = 1'b1;
        hazard_rd_seen       = -1;
        hazard_alloc_seen    = -1;
        hazard_watch         = 1'b1;
        send_host(0, 1, hazard_line, 1'b0, 1'b0);
        hazard_wait = 0;
        hazard_step = 1;
      end

      // Write W of the line, with R's RD placed relative to W's allocation
      1: begin
        hazard_wait++;
        if (hazard_wait < 4) return;
        if (sched_reads[ISSUE_SC].size() != 1) fail("directed read not queued for its RD");
        hazard_read_index = sched_reads[ISSUE_SC][0];
        send_host(0, 1, hazard_line, 1'b1, 1'b0);
        hazard_rd_due = int'(cycle) + 1 + hazard_offset;
        if (hazard_offset < 0) forced_read[ISSUE_SC] = hazard_read_index;
        hazard_wait = 0;
        hazard_step = 2;
      end

      2: begin
        if (int'(cycle) == hazard_rd_due) forced_read[ISSUE_SC] = hazard_read_index;
        if (int'(cycle) > hazard_rd_due) begin
          sched_hold[ISSUE_SC] = 1'b0;
          hazard_step          = 3;
        end
      end

      // Both entries must free
      3: begin
        hazard_timeout($sformatf("write with its read's RD at offset %0d", hazard_offset));
        if (!partition_idle(ISSUE_SC)) return;
        if (hazard_rd_seen - hazard_alloc_seen != hazard_offset) begin
          fail($sformatf(
               "RD came %0d cycles after the write's allocation, expected %0d",
               hazard_rd_seen - hazard_alloc_seen,
               hazard_offset
               ));
        end
        hazard_watch = 1'b0;
        send_host(0, 1, hazard_line, 1'b0, 1'b0);
        hazard_wait = 0;
        hazard_step = 4;
      end

      // A later read returns W's data, checked by the line monitor
      4: begin
        hazard_timeout("read after the write");
        if (!partition_idle(ISSUE_SC)) return;
        hazard_runs[CASE_ISSUE]++;
        if (hazard_offset < ISSUE_LAST_OFFSET) begin
          hazard_offset++;
          hazard_step = 0;
        end else begin
          hazard_offset = SCRUB_FIRST_GAP;
          next_case(CASE_SCRUB);
        end
      end
      default: ;
    endcase
  endtask

  task automatic drive_scrub_case();
    case (hazard_step)
      // Scrub read of the line
      0: begin
        if (!partition_idle(SCRUB_SC) || scrub_open || scrub_wb_pending) return;
        hazard_line = host_lines[2][SCRUB_SC][1];
        send_scrub(hazard_line, 1'b0, '0);
        hazard_wait = 0;
        hazard_step = 1;
      end

      // Host write W once the scrub line is back, in stage B in cycle c
      1: begin
        hazard_timeout("scrub read");
        if (!scrub_wb_pending) return;
        send_host(0, 2, hazard_line, 1'b1, 1'b0);
        hazard_rd_due = int'(cycle) + hazard_offset;
        hazard_step   = 2;
      end

      // The write-back in stage B in cycle c + gap must be dropped
      2: begin
        if (int'(cycle) != hazard_rd_due) return;
        hazard_dropped_before = scrub_wb_dropped;
        scrub_wb_pending      = 1'b0;
        send_scrub(scrub_req, 1'b1, scrub_value);
        hazard_step = 3;
      end

      3: begin
        if (scrub_wb_dropped != hazard_dropped_before + 1) begin
          fail("directed write-back not expected to drop");
        end
        hazard_wait = 0;
        hazard_step = 4;
      end

      // A later read returns W's data, checked by the line monitor
      4: begin
        hazard_timeout("write after a scrub read");
        if (!partition_idle(SCRUB_SC)) return;
        send_host(0, 2, hazard_line, 1'b0, 1'b0);
        hazard_wait = 0;
        hazard_step = 5;
      end

      5: begin
        hazard_timeout("read after the dropped write-back");
        if (!partition_idle(SCRUB_SC)) return;
        hazard_runs[CASE_SCRUB]++;
        if (hazard_offset < SCRUB_LAST_GAP) begin
          hazard_offset++;
          hazard_step = 0;
        end else begin
          next_case(CASE_REJECT);
        end
      end
      default: ;
    endcase
  endtask

  task automatic drive_reject_case();
    case (hazard_step)
      0: begin
        if (!partition_idle(REJECT_SC)) return;
        sched_hold[REJECT_SC] = 1'b1;
        hazard_step = 1;
      end

      // One reject a cycle, by turns: ACCESS write and read, stale write and
      // read, and a write-back with no scrub read of its line
      1: begin
        case (hazard_sent % 5)
          0: send_host(0, 0, bad_lines[REJECT_SC][0], 1'b1, 1'b0);
          1: send_host(0, 0, bad_lines[REJECT_SC][0], 1'b0, 1'b0);
          2: send_host(0, 0, host_lines[0][REJECT_SC][1], 1'b1, 1'b1);
          3: send_host(0, 0, host_lines[0][REJECT_SC][1], 1'b0, 1'b1);
          default: send_scrub(host_lines[1][REJECT_SC][2], 1'b1, random_line());
        endcase
        hazard_sent++;
        if (hazard_sent == REJECTS) begin
          hazard_sent = 0;
          hazard_step = 2;
        end
      end

      // Every entry of the partition, reads first
      2: begin
        bit is_write;
        int lane;
        is_write = (hazard_sent >= ENTRIES);
        lane     = is_write ? 1 : 0;
        if (!entry_free(REJECT_SC, is_write)) begin
          fail($sformatf(
               "%s %0d of %0d found no free entry after the rejects",
               is_write ? "write" : "read",
               hazard_sent % ENTRIES,
               ENTRIES
               ));
        end
        send_host(0, lane, host_lines[lane][REJECT_SC][hazard_sent%LINES_PER_SC], is_write, 1'b0);
        hazard_sent++;
        if (hazard_sent == 2 * ENTRIES) begin
          hazard_wait = 0;
          hazard_step = 3;
        end
      end

      3: begin
        hazard_wait++;
        if (hazard_wait < 3) return;
        if (free_read[REJECT_SC] != 0 || free_write[REJECT_SC] != 0) begin
          fail("free counts not zero with every entry admitted");
        end
        sched_hold[REJECT_SC] = 1'b0;
        hazard_wait = 0;
        hazard_step = 4;
      end

      4: begin
        hazard_timeout("full partition");
        if (!partition_idle(REJECT_SC)) return;
        hazard_runs[CASE_REJECT]++;
        next_case(CASE_DONE);
        traffic_on = 1'b1;
      end
      default: ;
    endcase
  endtask

  task automatic drive_hazard_cases();
    case (hazard_case)
      CASE_ISSUE: drive_issue_case();
      CASE_SCRUB: drive_scrub_case();
      CASE_REJECT: drive_reject_case();
      default: ;
    endcase
  endtask

  // ---- Lane resets ----
  task automatic start_lane_reset(int lane);
    lane_flushing[lane]  = 1'b1;
    lane_flush_age[lane] = 0;
    lane_gen[lane]       = !lane_gen[lane];
    lane_resets++;
    for (int sc = 0; sc < SC; sc++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (rd_live[sc][i] && !rd_scrub[sc][i] && rd_lane[sc][i] == lane) begin
          rd_abandoned[sc][i] = 1'b1;
        end
      end
    end
    for (int tag = 0; tag < TAGS; tag++) begin
      if (tag_state[lane][tag] == 1) tag_state[lane][tag] = 2;
    end
    for (int sc = 0; sc < SC; sc++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (wr_live[sc][i] && wr_lane[sc][i] == lane) wr_old[sc][i] = 1'b1;
      end
    end
  endtask

  // ---- Input drive ----
  always @(negedge clk) begin
    if (rst_n) begin
      adm_valid = '0;
      adm_req   = '0;
      adm_data  = '0;
      sc_used   = '0;

      // Lane resets and their end once the old entries have gone
      for (int lane = 0; lane < NLANES; lane++) begin
        if (lane_flushing[lane]) begin
          lane_flush_age[lane]++;
          if (lane_flush_age[lane] > 3 && !lane_old_busy[lane]) begin
            for (int sc = 0; sc < SC; sc++) begin
              for (int i = 0; i < ENTRIES; i++) begin
                if (rd_live[sc][i] && rd_abandoned[sc][i] && rd_lane[sc][i] == lane) begin
                  fail($sformatf(
                       "lane %0d old generation idle with read entry %0d/%0d live", lane, sc, i));
                end
              end
              for (int i = 0; i < ENTRIES; i++) begin
                if (wr_live[sc][i] && wr_old[sc][i] && wr_lane[sc][i] == lane) begin
                  fail($sformatf(
                       "lane %0d old generation idle with write entry %0d/%0d live", lane, sc, i));
                end
              end
              if (local_expect[sc] && !local_expect_scrub[sc] && local_expect_lane[sc] == lane) begin
                fail("lane old generation idle with a local read pending");
              end
            end
            for (int tag = 0; tag < TAGS; tag++) begin
              if (tag_state[lane][tag] == 2) tag_state[lane][tag] = 0;
            end
            lane_flushing[lane] = 1'b0;
          end
        end
      end
      if (traffic_on && rng.below(3000) == 0) begin
        int lane;
        lane = rng.below(NLANES);
        if (!lane_flushing[lane]) start_lane_reset(lane);
      end

      // Drain epoch flips, each for the release of one host's extent. A
      // request whose table read falls in the flip's cycle is stale.
      ext_update = '0;
      if (traffic_on && rng.below(500) == 0) begin
        epoch = !epoch;
        epoch_flips++;
        ext_update.flip        = 1'b1;
        ext_update.flip_extent = epm_extent_id_t'(HOST_EXTENT + rng.below(NLANES));
      end

      // Region 2 of the clearing extent is cleared once in the middle. Its
      // completion is forwarded a cycle before the map shows it.
      if (clear_stage == 0 && cycle > 8000) begin
        clear_stage = 1;
      end
      if (clear_stage == 1 && clear_admits_seen == SC * 2) begin
        ext_update.map_set        = 1'b1;
        ext_update.map_set_slot   = '0;
        ext_update.map_set_region = 12'd2;
        clear_stage               = 3;
      end else if (clear_stage == 3) begin
        clear_map[0][2] = 1'b1;
        clear_stage     = 2;
      end

      if (directed_step < 6) begin
        drive_directed();
      end else if (hazard_case != CASE_DONE) begin
        drive_hazard_cases();
      end else begin
        drive_random_grants(!traffic_on);
      end

      for (int sc = 0; sc < SC; sc++) begin
        // Scheduler: one column command per subchannel, any legal order
        col_issue[sc] = '0;
        if (sched_stall[sc] > 0) begin
          sched_stall[sc]--;
        end else if (rng.below(1000) < 5) begin
          sched_stall[sc] = rng.below(151);
        end
        if (forced_read[sc] >= 0) begin
          int position;
          position = -1;
          foreach (sched_reads[sc][i]) begin
            if (sched_reads[sc][i] == forced_read[sc]) position = i;
          end
          if (position < 0) fail("forced RD for a read that is not queued");
          col_issue[sc].valid    = 1'b1;
          col_issue[sc].is_write = 1'b0;
          col_issue[sc].index    = epm_entry_t'(forced_read[sc]);
          sched_reads[sc].delete(position);
          forced_read[sc] = -1;
        end else if (!sched_hold[sc] && sched_stall[sc] == 0 && rng.below(100) < 60) begin
          int ready_writes[$];
          ready_writes.delete();
          foreach (sched_writes[sc][i]) begin
            if (!wr_blocked[sc][sched_writes[sc][i]]) ready_writes.push_back(i);
          end
          if (sched_reads[sc].size() > 0 && (ready_writes.size() == 0 || rng.below(2) == 0)) begin
            int pick;
            pick = rng.below(sched_reads[sc].size());
            col_issue[sc].valid    = 1'b1;
            col_issue[sc].is_write = 1'b0;
            col_issue[sc].index    = epm_entry_t'(sched_reads[sc][pick]);
            sched_reads[sc].delete(pick);
          end else if (ready_writes.size() > 0) begin
            int pick;
            pick = ready_writes[rng.below(ready_writes.size())];
            col_issue[sc].valid    = 1'b1;
            col_issue[sc].is_write = 1'b1;
            col_issue[sc].index    = epm_entry_t'(sched_writes[sc][pick]);
            sched_writes[sc].delete(pick);
          end
        end

        // Write data done, at most one a cycle
        wr_data_done[sc] = '0;
        if (done_due[sc].size() > 0 && done_due[sc][0] <= int'(cycle)) begin
          wr_data_done[sc].valid = 1'b1;
          wr_data_done[sc].index = epm_entry_t'(done_index[sc][0]);
          void'(done_due[sc].pop_front());
          void'(done_index[sc].pop_front());
        end

        // Local reads, zero fills and forward copies, at most one a cycle
        fwd_done[sc] = '0;
        if (local_due[sc].size() > 0 && local_due[sc][0] <= int'(cycle)) begin
          epm_local_rd_t request;
          request = local_req[sc].pop_front();
          void'(local_due[sc].pop_front());
          ready_index[sc].push_back(int'(request.read_index));
          if (request.zero) begin
            ready_data[sc].push_back('0);
          end else begin
            ready_data[sc].push_back(wbuf[sc][request.write_index]);
            fwd_done[sc].valid = 1'b1;
            fwd_done[sc].index = request.write_index;
          end
        end

        // DRAM read data after its latency, in column order
        while (line_due[sc].size() > 0 && line_due[sc][0] <= int'(cycle)) begin
          void'(line_due[sc].pop_front());
          ready_index[sc].push_back(line_index[sc].pop_front());
          ready_data[sc].push_back(line_data[sc].pop_front());
        end

        dp_line_valid[sc] = out_valid[sc];
        dp_line[sc]       = '0;
        if (out_valid[sc]) begin
          dp_line[sc].index = epm_entry_t'(out_index[sc]);
          dp_line[sc].data  = out_data[sc];
        end
        dp_line_next[sc] = '0;
        if (!late_wait[sc] && ready_index[sc].size() > 0) begin
          dp_line_next[sc].valid = 1'b1;
          dp_line_next[sc].index = epm_entry_t'(ready_index[sc][0]);
        end
      end

      // A port takes no line while it flushes, from the cycle of its flip on
      for (int lane = 0; lane < NLANES; lane++) begin
        line_ready[lane] = !lane_flushing[lane] && (rng.below(100) < 70);
      end
    end
  end

  // ---- Monitor: registered outputs of the previous cycle ----
  task automatic check_registered();
    for (int k = 0; k < 2; k++) begin
      epm_short_rsp_t expect_rsp;
      expect_rsp = rsp_expect[k];
      if (expect_rsp.valid && (lane_gen[expect_rsp.lane] != rsp_expect_gen[k])) begin
        expect_rsp.valid = 1'b0;
      end
      if (adm_rsp[k].valid != expect_rsp.valid ||
          (expect_rsp.valid && adm_rsp[k] != expect_rsp)) begin
        fail($sformatf("admission response %0d: got %p, expected %p", k, adm_rsp[k], expect_rsp));
      end
      if (rsp_expect[k].valid) begin
        tag_state[rsp_expect[k].lane][rsp_expect[k].tag] =
            (tag_state[rsp_expect[k].lane][rsp_expect[k].tag] == 2) ? 2 : 0;
      end
      if (retire[k].valid != reject_expect[k].valid ||
          (retire[k].valid && retire[k].host != reject_expect[k].host)) begin
        fail($sformatf("reject retire %0d: got %p, expected %p", k, retire[k], reject_expect[k]));
      end
      if (err_report[k].valid != (rsp_expect[k].valid && rsp_expect[k].status == STS_ACCESS) ||
          (err_report[k].valid && (err_report[k].kind != ERR_ACCESS ||
                                   err_report[k].host != rsp_expect[k].host ||
                                   err_report[k].haddr != haddr_expect[k]))) begin
        fail($sformatf("error report %0d does not match the reject", k));
      end
    end
    for (int sc = 0; sc < SC; sc++) begin
      if (retire[2+sc].valid != drop_expect[sc].valid ||
          (retire[2+sc].valid && retire[2+sc].host != drop_expect[sc].host)) begin
        fail($sformatf("drop retire %0d: got %p, expected %p", sc, retire[2+sc], drop_expect[sc]));
      end
    end
    if (clr_admitted != clr_expect) begin
      fail("clear admitted pulse does not match the zero writes");
    end
    if (clr_admitted) clear_admits_seen++;

    for (int e = 0; e < 2; e++) begin
      if (busy_expect[e] && epoch_idle[e]) fail($sformatf("epoch %0d idle with live entries", e));
      if (idle_expect[e] && !epoch_idle[e])
        fail($sformatf("epoch %0d not idle without entries", e));
    end

    // Local reads decided at allocation a cycle ago
    for (int sc = 0; sc < SC; sc++) begin
      if (local_rd[sc].valid != local_expect[sc]) begin
        fail($sformatf(
             "local read on subchannel %0d: got %0d, expected %0d",
             sc,
             local_rd[sc].valid,
             local_expect[sc]
             ));
      end
      if (local_expect[sc]) begin
        int index;
        index = int'(local_rd[sc].read_index);
        if (local_rd[sc].zero != local_expect_zero[sc] ||
            (!local_expect_zero[sc] && int'(local_rd[sc].write_index) != local_expect_write[sc])) begin
          fail($sformatf("local read on subchannel %0d has the wrong source", sc));
        end
        if (rd_live[sc][index]) fail("local read allocated a live read entry");
        rd_live[sc][index] = 1'b1;
        rd_needs_rd[sc][index] = 1'b0;
        rd_scrub[sc][index] = local_expect_scrub[sc];
        rd_abandoned[sc][index] = !local_expect_scrub[sc] &&
            (tag_state[local_expect_lane[sc]][local_expect_tag[sc]] == 2);
        rd_epoch[sc][index] = local_expect_epoch[sc];
        rd_lane[sc][index] = local_expect_lane[sc];
        rd_tag[sc][index] = local_expect_tag[sc];
        rd_expect[sc][index] = local_expect_data[sc];
        rd_key[sc][index] = local_expect_key[sc];
        local_req[sc].push_back(local_rd[sc]);
        local_due[sc].push_back(int'(cycle) + rng.range(1, 12));
        local_expect[sc] = 1'b0;
      end
    end
  endtask

  // ---- Monitor: blocked writes ----
  // A write is blocked while the write it found as tail has not issued, or a
  // read it found waiting for a RD has not issued.
  task automatic check_blocked();
    for (int sc = 0; sc < SC; sc++) begin
      for (int w = 0; w < ENTRIES; w++) begin
        bit expected;
        expected = 1'b0;
        if (wr_live[sc][w] && !wr_issued[sc][w]) begin
          if (wr_waits_for[sc][w] >= 0 && !wr_issued[sc][wr_waits_for[sc][w]]) expected = 1'b1;
          for (int r = 0; r < ENTRIES; r++) begin
            if (wr_war[sc][w][r] && rd_needs_rd[sc][r]) expected = 1'b1;
          end
        end
        if (wr_live[sc][w] && !wr_issued[sc][w] && wr_blocked[sc][w] != expected) begin
          string detail;
          detail = $sformatf("waits for %0d", wr_waits_for[sc][w]);
          if (wr_waits_for[sc][w] >= 0)
            detail = {detail, $sformatf(" issued %0d", wr_issued[sc][wr_waits_for[sc][w]])};
          for (int r = 0; r < ENTRIES; r++) begin
            if (wr_war[sc][w][r])
              detail = {detail, $sformatf(" read %0d needs %0d", r, rd_needs_rd[sc][r])};
          end
          fail($sformatf(
               "write %0d/%0d blocked %0d, expected %0d (%s)",
               sc,
               w,
               wr_blocked[sc][w],
               expected,
               detail
               ));
        end
        blocked_checks++;
      end
      if (free_read[sc] != (ENTRY_W + 1)'(ENTRIES - rd_count[sc] - rd_dropped[sc])) begin
        fail($sformatf(
             "free read count %0d on subchannel %0d, expected %0d",
             free_read[sc],
             sc,
             ENTRIES - rd_count[sc] - rd_dropped[sc]
             ));
      end
      if (free_write[sc] != (ENTRY_W + 1)'(ENTRIES - wr_count[sc] - wr_dropped[sc] -
                                            wr_freed_last[sc] - wr_dropped_last[sc])) begin
        fail($sformatf(
             "free write count %0d on subchannel %0d, expected %0d",
             free_write[sc],
             sc,
             ENTRIES - wr_count[sc] - wr_dropped[sc] - wr_freed_last[sc] - wr_dropped_last[sc]
             ));
      end
    end
  endtask

  // ---- Monitor: column commands and data events ----
  task automatic try_free_write(int sc, int w);
    if (wr_done[sc][w] && wr_pins[sc][w] == 0) begin
      wr_live[sc][w] = 1'b0;
      wr_count[sc]--;
      wr_freed_last[sc]++;
      live_epoch[wr_epoch[sc][w]]--;
      if (youngest_write.exists(wr_key[sc][w]) && youngest_write[wr_key[sc][w]] == w) begin
        youngest_write.delete(wr_key[sc][w]);
      end
      last_progress = cycle;
    end
  endtask

  task automatic monitor_issue();
    wr_freed_last = '{default: 0};
    for (int sc = 0; sc < SC; sc++) begin
      int index;
      index = int'(col_issue[sc].index);
      if (col_issue[sc].valid && !col_issue[sc].is_write) begin
        if (!rd_live[sc][index] || !rd_needs_rd[sc][index])
          fail("RD issued for a read that needs none");
        rd_needs_rd[sc][index] = 1'b0;
        for (int w = 0; w < ENTRIES; w++) wr_war[sc][w][index] = 1'b0;
        if (hazard_watch && rd_key[sc][index] == key_of(hazard_line)) hazard_rd_seen = int'(cycle);
        last_line_due[sc] = (last_line_due[sc] > int'(cycle) + 4) ? last_line_due[sc] :
            int'(cycle) + 4 + rng.below(21);
        line_due[sc].push_back(last_line_due[sc]);
        line_index[sc].push_back(index);
        line_data[sc].push_back(dram_mem[rd_key[sc][index]]);
      end
      if (col_issue[sc].valid && col_issue[sc].is_write) begin
        if (!wr_live[sc][index] || wr_issued[sc][index])
          fail($sformatf(
               "WR issued for write %0d/%0d not waiting (live %0d issued %0d)",
               sc,
               index,
               wr_live[sc][index],
               wr_issued[sc][index]
               ));
        wr_issued[sc][index] = 1'b1;
        for (int w = 0; w < ENTRIES; w++) begin
          if (wr_waits_for[sc][w] == index) wr_waits_for[sc][w] = -1;
        end
        dram_mem[wr_key[sc][index]] = wbuf[sc][index];
        last_done_due[sc] = (last_done_due[sc] >= int'(cycle) + 3) ? last_done_due[sc] + 1 :
            int'(cycle) + 3 + rng.below(16);
        done_due[sc].push_back(last_done_due[sc]);
        done_index[sc].push_back(index);
      end
      if (wr_data_done[sc].valid) begin
        wr_done[sc][wr_data_done[sc].index] = 1'b1;
        try_free_write(sc, int'(wr_data_done[sc].index));
      end
      if (fwd_done[sc].valid) begin
        wr_pins[sc][fwd_done[sc].index]--;
        try_free_write(sc, int'(fwd_done[sc].index));
      end
    end
  endtask

  // ---- Monitor: admissions ----
  function automatic bit owner_ok(epm_dec_req_t req);
    epm_extent_t extent;
    extent = extents[req.extent];
    return (extent.state == EXT_ACTIVE || extent.state == EXT_CLEARING) && extent.owner == req.host;
  endfunction

  // Requests that passed stage B, allocated in the next cycle
  typedef struct {
    epm_dec_req_t req;
    bit [30:0]    key;
    bit           host;
    epm_line_t    data;
    int           slot;
    bit           zero;
    bit           epoch;
    bit           gen;
    bit           hits_scrub;
  } held_t;

  held_t held[$];

  task automatic allocate(held_t entry);
    epm_dec_req_t req;
    int           sc;
    int           index;
    bit           old_gen;

    if (entry.hits_scrub) scrub_written = 1'b1;
    req     = entry.req;
    sc      = int'(req.sc);
    old_gen = (lane_gen[req.lane] != entry.gen);
    if (old_gen && !lane_flushing[req.lane]) fail("lane reopened with an old request still held");

    if (req.is_write) begin
      if (!sched_alloc[sc].valid || !sched_alloc[sc].is_write ||
          int'(sched_alloc[sc].index) != entry.slot || sched_alloc[sc].dram != req.dram) begin
        fail($sformatf("write on subchannel %0d not passed to the scheduler in its slot", sc));
      end
      index = entry.slot;
      if (wr_live[sc][index]) fail("write allocated a live write entry");
      writes_admitted++;
      wr_live[sc][index]      = 1'b1;
      wr_old[sc][index]       = entry.host && old_gen;
      wr_lane[sc][index]      = entry.host ? int'(req.lane) : -1;
      wr_issued[sc][index]    = 1'b0;
      wr_done[sc][index]      = 1'b0;
      wr_pins[sc][index]      = 0;
      wr_epoch[sc][index]     = entry.epoch;
      wr_key[sc][index]       = entry.key;
      wr_waits_for[sc][index] = -1;
      if (youngest_write.exists(entry.key) && !wr_issued[sc][youngest_write[entry.key]]) begin
        wr_waits_for[sc][index] = youngest_write[entry.key];
      end
      for (int r = 0; r < ENTRIES; r++) begin
        wr_war[sc][index][r] = rd_live[sc][r] && rd_needs_rd[sc][r] && (rd_key[sc][r] == entry.key);
      end
      youngest_write[entry.key] = index;
      if (hazard_watch && entry.key == key_of(hazard_line)) hazard_alloc_seen = int'(cycle);
      live_epoch[entry.epoch]++;
      busy_expect[entry.epoch] = 1'b1;
      idle_expect[entry.epoch] = 1'b0;
      sched_writes[sc].push_back(index);
      ref_mem[entry.key] = entry.data;
      if (directed_step >= 1 && directed_step <= 5 && entry.key == key_of(directed_line)) begin
        if (directed_first_write < 0) directed_first_write = index;
        else directed_second_write = index;
      end
    end else begin
      bit forward;
      forward = !entry.zero && youngest_write.exists(entry.key) &&
          !wr_issued[sc][youngest_write[entry.key]];
      reads_admitted++;
      live_epoch[entry.epoch]++;
      busy_expect[entry.epoch] = 1'b1;
      idle_expect[entry.epoch] = 1'b0;
      if (entry.zero || forward) begin
        if (sched_alloc[sc].valid) fail("local read also sent to the scheduler");
        if (entry.zero) zero_fills++;
        if (forward) begin
          forwards++;
          wr_pins[sc][youngest_write[entry.key]]++;
        end
        local_expect[sc]       = 1'b1;
        local_expect_zero[sc]  = entry.zero;
        local_expect_write[sc] = forward ? youngest_write[entry.key] : -1;
        local_expect_lane[sc]  = int'(req.lane);
        local_expect_tag[sc]   = int'(req.tag);
        local_expect_scrub[sc] = (req.source == SRC_SCRUB);
        local_expect_epoch[sc] = entry.epoch;
        local_expect_data[sc]  = ref_mem[entry.key];
        local_expect_key[sc]   = entry.key;
      end else begin
        if (!sched_alloc[sc].valid || sched_alloc[sc].is_write || sched_alloc[sc].dram != req.dram) begin
          fail($sformatf("read on subchannel %0d not sent to the scheduler", sc));
        end
        if (sched_alloc[sc].cls != (entry.host ? req.cls : CLASS_BW))
          fail("scheduler entry has the wrong class");
        index = int'(sched_alloc[sc].index);
        if (rd_live[sc][index]) fail("read allocated a live read entry");
        rd_live[sc][index]      = 1'b1;
        rd_needs_rd[sc][index]  = 1'b1;
        rd_scrub[sc][index]     = (req.source == SRC_SCRUB);
        rd_abandoned[sc][index] = (req.source != SRC_SCRUB) && old_gen;
        rd_epoch[sc][index]     = entry.epoch;
        rd_lane[sc][index]      = int'(req.lane);
        rd_tag[sc][index]       = int'(req.tag);
        rd_expect[sc][index]    = ref_mem[entry.key];
        rd_key[sc][index]       = entry.key;
        sched_reads[sc].push_back(index);
      end
    end
  endtask

  task automatic monitor_admissions();
    held_t    next_held[$];
    bit [SC-1:0] allocating;

    rsp_expect    = '0;
    reject_expect = '0;
    clr_expect    = 1'b0;
    wr_dropped_last = wr_dropped;
    rd_dropped      = '{default: 0};
    wr_dropped      = '{default: 0};

    // Allocation of the requests that passed stage B a cycle ago
    allocating = '0;
    foreach (held[i]) begin
      allocating[held[i].req.sc] = 1'b1;
      allocate(held[i]);
    end
    for (int sc = 0; sc < SC; sc++) begin
      if (!allocating[sc] && sched_alloc[sc].valid) fail("scheduler entry without a request");
    end

    // Stage B
    for (int k = 0; k < 2; k++) begin
      epm_dec_req_t        req;
      int                  sc;
      bit           [30:0] key;
      bit                  host;
      held_t               entry;

      if (!adm_valid[k]) continue;
      req  = adm_req[k];
      sc   = int'(req.sc);
      key  = key_of(req);
      host = (req.source == SRC_HOST);
      if (int'(epoch) == 0) idle_expect[0] = 1'b0;
      else idle_expect[1] = 1'b0;

      // Every granted write is written to a slot that no live or held write uses
      entry.slot = -1;
      entry.hits_scrub = 1'b0;
      if (req.is_write) begin
        if (!wb_write[sc].valid ||
            wb_write[sc].data != ((req.source == SRC_CLEAR) ? '0 : adm_data[k])) begin
          fail($sformatf("write on subchannel %0d not written to the buffer", sc));
        end
        entry.slot = int'(wb_write[sc].index);
        if (wr_live[sc][entry.slot]) fail("write buffer slot of a live write overwritten");
        foreach (held[i]) begin
          if (held[i].req.sc == req.sc && held[i].slot == entry.slot)
            fail("write buffer slot of a held write overwritten");
        end
        wbuf[sc][entry.slot] = wb_write[sc].data;
      end

      if (host) begin
        rsp_expect_gen[k]    = lane_gen[req.lane];
        rsp_expect[k].lane   = req.lane;
        rsp_expect[k].opcode = req.is_write ? OPC_WRITE : OPC_READ;
        rsp_expect[k].host   = req.host;
        rsp_expect[k].tag    = req.tag;
        if (!owner_ok(req) || req.stale ||
            (ext_update.flip && (req.extent == ext_update.flip_extent))) begin
          rejects++;
          if (!req.stale && owner_ok(req)) flip_rejects++;
          haddr_expect[k] = haddr_of[key];
          rsp_expect[k].valid  = 1'b1;
          rsp_expect[k].status = STS_ACCESS;
          if (!req.is_write) begin
            reject_expect[k].valid = 1'b1;
            reject_expect[k].host  = req.host;
          end
          if (req.is_write) wr_dropped[sc]++;
          else rd_dropped[sc]++;
          continue;
        end
      end

      if (req.is_write) begin
        if (req.source == SRC_SCRUB) begin
          scrub_writebacks++;
          if (scrub_written || key != scrub_key) begin
            scrub_wb_dropped++;
            wr_dropped[sc]++;
            continue;
          end
        end
        wr_count[sc]++;
        // The tracker sees the write in its allocation cycle
        entry.hits_scrub = (scrub_open || scrub_wb_pending) && key == scrub_key &&
            req.source != SRC_SCRUB;
        if (host) begin
          rsp_expect[k].valid  = 1'b1;
          rsp_expect[k].status = STS_OK;
        end
        if (req.source == SRC_CLEAR) begin
          clr_expect = 1'b1;
          clears_admitted++;
        end
      end else begin
        rd_count[sc]++;
        if (req.source == SRC_SCRUB) begin
          scrub_reads++;
          scrub_open    = 1'b1;
          scrub_key     = key;
          scrub_written = 1'b0;
          scrub_req     = req;
        end
      end

      entry.req   = req;
      entry.key   = key;
      entry.host  = host;
      entry.data  = req.is_write ? wb_write[sc].data : '0;
      entry.zero  = !req.is_write && zero_region(req);
      entry.epoch = epoch;
      entry.gen   = lane_gen[req.lane];
      next_held.push_back(entry);
    end

    // Subchannels without a granted write see no buffer write
    for (int sc = 0; sc < SC; sc++) begin
      bit granted;
      granted = 1'b0;
      for (int k = 0; k < 2; k++) begin
        granted |= adm_valid[k] && adm_req[k].is_write && (int'(adm_req[k].sc) == sc);
      end
      if (!granted && wb_write[sc].valid) fail("write buffer written without a write grant");
    end

    held = next_held;
  endtask

  // ---- Data path output ----
  task automatic advance_output(int sc);
    bit free;
    free = !dp_line_valid[sc] || dp_line_ready[sc];
    if (dp_line_valid[sc] && dp_line_ready[sc]) out_valid[sc] = 1'b0;
    if (late_wait[sc]) begin
      out_valid[sc] = 1'b1;
      out_index[sc] = late_index[sc];
      out_data[sc]  = late_data[sc];
      late_wait[sc] = 1'b0;
    end else if (free && dp_line_next[sc].valid) begin
      int        index;
      epm_line_t data;
      index = ready_index[sc].pop_front();
      data  = ready_data[sc].pop_front();
      if (index != int'(dp_line_next[sc].index)) fail("early index model out of step");
      if (rng.below(8) == 0) begin
        late_wait[sc]  = 1'b1;
        late_index[sc] = index;
        late_data[sc]  = data;
        late_lines++;
      end else begin
        out_valid[sc] = 1'b1;
        out_index[sc] = index;
        out_data[sc]  = data;
      end
    end
  endtask

  // ---- Monitor: lines ----
  task automatic monitor_lines();
    int        expect_lane[$];
    int        expect_tag [$];
    epm_line_t expect_data[$];
    bit        scrub_seen;

    drop_expect = '0;
    scrub_seen  = 1'b0;
    for (int sc = 0; sc < SC; sc++) begin
      int index;
      advance_output(sc);
      if (!(dp_line_valid[sc] && dp_line_ready[sc])) continue;
      index = int'(dp_line[sc].index);
      if (!rd_live[sc][index]) fail("line taken for a free read entry");
      if (rd_scrub[sc][index]) begin
        scrub_seen = 1'b1;
        if (!scrub_line.valid || int'(scrub_line.sc) != sc || scrub_line.data != rd_expect[sc][index] ||
            scrub_line.dram != scrub_req.dram) begin
          fail("scrub line does not match the reference");
        end
        if (scrub_line.cancelled != scrub_written) fail("scrub line cancel flag is wrong");
        scrub_open  = 1'b0;
        scrub_value = scrub_line.data;
        if (!scrub_line.cancelled || rng.below(2) == 0) begin
          scrub_wb_pending = 1'b1;
          scrub_wb_due     = int'(cycle) + rng.range(2, 40);
        end
      end else if (rd_abandoned[sc][index]) begin
        drops++;
        drop_expect[sc].valid = 1'b1;
        drop_expect[sc].host  = epm_host_t'(rd_lane[sc][index]);
      end else begin
        expect_lane.push_back(rd_lane[sc][index]);
        expect_tag.push_back(rd_tag[sc][index]);
        expect_data.push_back(rd_expect[sc][index]);
      end
      rd_live[sc][index] = 1'b0;
      rd_count[sc]--;
      live_epoch[rd_epoch[sc][index]]--;
      last_progress = cycle;
    end
    if (scrub_line.valid != scrub_seen) fail("scrub line without a scrub entry");

    for (int lane = 0; lane < NLANES; lane++) begin
      bit found;
      if (!(line_valid[lane] && line_ready[lane])) continue;
      found = 1'b0;
      foreach (expect_lane[i]) begin
        if (expect_lane[i] == lane && expect_tag[i] == int'(line[lane].tag)) begin
          if (line[lane].data != expect_data[i]) begin
            fail($sformatf(
                 "lane %0d tag %0d read data differs from the reference", lane, expect_tag[i]));
          end
          if (int'(line[lane].host) != lane || line[lane].poison) fail("line host or poison wrong");
          expect_lane.delete(i);
          expect_tag.delete(i);
          expect_data.delete(i);
          found = 1'b1;
          break;
        end
      end
      if (!found) fail($sformatf("lane %0d got a line with no matching read", lane));
      if (tag_state[lane][line[lane].tag] != 1) fail("line for a tag not in flight");
      tag_state[lane][line[lane].tag] = 0;
      lines_delivered++;
    end
    if (expect_lane.size() != 0) fail("read line consumed without reaching its lane");
  endtask

  // ---- Monitor ----
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      check_registered();
      check_blocked();
      // Entries freed in this cycle still count as live for the epoch
      for (int e = 0; e < 2; e++) begin
        busy_expect[e] = (live_epoch[e] != 0);
        idle_expect[e] = (live_epoch[e] == 0);
      end
      monitor_issue();
      monitor_admissions();
      monitor_lines();
      if (int'(cycle - last_progress) > STALL_LIMIT) begin
        string detail;
        detail = "";
        for (int sc = 0; sc < SC; sc++) begin
          detail = {
            detail,
            $sformatf(
                " sc%0d reads %0d writes %0d queued %0d/%0d",
                sc,
                rd_count[sc],
                wr_count[sc],
                sched_reads[sc].size(),
                sched_writes[sc].size()
            )
          };
        end
        fail($sformatf(
             "no entry freed for too long (watchdog):%s scrub write-back %0d flushing %p",
             detail,
             scrub_wb_pending,
             lane_flushing
             ));
      end
    end
  end

  // ---- Sequence ----
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);

    adm_valid     = '0;
    adm_req       = '0;
    adm_data      = '0;
    col_issue     = '0;
    fwd_done      = '0;
    wr_data_done  = '0;
    ext_update    = '0;
    dp_line_next  = '0;
    dp_line_valid = '0;
    dp_line       = '0;
    line_ready    = '0;
    epoch         = 1'b0;
    lane_gen      = '0;
    rsp_expect    = '0;
    reject_expect = '0;
    drop_expect   = '0;
    idle_expect   = '0;
    busy_expect   = '0;
    forced_read   = '{default: -1};
    hazard_case   = CASE_ISSUE;
    hazard_offset = ISSUE_FIRST_OFFSET;

    // Extent table and one clearing extent with regions 0 and 1 cleared
    extents       = '0;
    for (int e = 0; e < EXTENTS; e++) extents[e].dirty = 1'b1;
    for (int host = 0; host < NLANES; host++) begin
      extents[HOST_EXTENT+host].state = EXT_ACTIVE;
      extents[HOST_EXTENT+host].owner = epm_host_t'(host);
    end
    extents[CLEAR_EXTENT].state = EXT_CLEARING;
    extents[CLEAR_EXTENT].owner = 4'd0;
    extents[DRAIN_EXTENT].state = EXT_DRAINING;
    extents[DRAIN_EXTENT].owner = 4'd1;
    clear_active    = 4'b0001;
    clear_extent    = '0;
    clear_extent[0] = 9'(CLEAR_EXTENT);
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) clear_map[slot] = '0;
    clear_map[0][0] = 1'b1;
    clear_map[0][1] = 1'b1;

    setup_lines();

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Directed sequence first, then random traffic
    wait (traffic_on);
    $display("tb_epm_tracker: directed sequences drained at cycle %0d", cycle);
    if (hazard_runs[CASE_ISSUE] != ISSUE_LAST_OFFSET - ISSUE_FIRST_OFFSET + 1 ||
        hazard_runs[CASE_SCRUB] != SCRUB_LAST_GAP - SCRUB_FIRST_GAP + 1 ||
        hazard_runs[CASE_REJECT] != 1) begin
      fail("a same-cycle case did not run");
    end
    wait (cycle >= RANDOM_CYCLES);
    traffic_on = 1'b0;

    // Drain
    wait (cycle >= RANDOM_CYCLES + 50);
    for (int i = 0; i < DRAIN_LIMIT; i++) begin
      bit idle;
      @(posedge clk);
      idle = !scrub_wb_pending && (adm_valid == '0) && (held.size() == 0);
      for (int sc = 0; sc < SC; sc++) idle &= (rd_count[sc] == 0) && (wr_count[sc] == 0);
      for (int lane = 0; lane < NLANES; lane++) idle &= !lane_flushing[lane];
      if (idle) break;
    end
    repeat (5) @(posedge clk);
    for (int sc = 0; sc < SC; sc++) begin
      if (rd_count[sc] != 0 || wr_count[sc] != 0 || free_read[sc] != 6'(ENTRIES) ||
          free_write[sc] != 6'(ENTRIES)) begin
        fail($sformatf(
             "subchannel %0d did not drain: %0d reads, %0d writes, %0d and %0d entries free",
             sc,
             rd_count[sc],
             wr_count[sc],
             free_read[sc],
             free_write[sc]
             ));
      end
    end
    if (epoch_idle != 2'b11) fail("epochs not idle after the drain");
    if (lane_old_busy != '0) fail("old generation busy after the drain");
    for (int lane = 0; lane < NLANES; lane++) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (tag_state[lane][tag] != 0)
          fail($sformatf("lane %0d tag %0d never answered", lane, tag));
      end
    end

    // Every feature must have been exercised
    if (forwards < 50 || zero_fills < 50 || rejects < 50 || drops < 5 || scrub_reads < 5 ||
        scrub_wb_dropped < 1 || scrub_writebacks - scrub_wb_dropped < 1 || clears_admitted != SC * 2 ||
        clear_stage != 2 || lane_resets < 3 || epoch_flips < 10 || late_lines < 50 ||
        flip_rejects < 1) begin
      fail($sformatf(
           {
             "coverage too low: forwards %0d zero fills %0d rejects %0d drops %0d scrub reads %0d",
             " write-backs %0d dropped %0d clears %0d stage %0d lane resets %0d epoch flips %0d",
             " late lines %0d flip rejects %0d"
           },
           forwards,
           zero_fills,
           rejects,
           drops,
           scrub_reads,
           scrub_writebacks,
           scrub_wb_dropped,
           clears_admitted,
           clear_stage,
           lane_resets,
           epoch_flips,
           late_lines,
           flip_rejects
           ));
    end

    $display("tb_epm_tracker: %0d reads, %0d writes, %0d forwards, %0d zero fills, %0d rejects",
             reads_admitted, writes_admitted, forwards, zero_fills, rejects);
    $display("tb_epm_tracker: %0d lines, %0d old-generation drops in %0d lane resets",
             lines_delivered, drops, lane_resets);
    $display("tb_epm_tracker: %0d lines a cycle behind their early index", late_lines);
    $display("tb_epm_tracker: %0d rejects for a table read in the cycle of an epoch flip",
             flip_rejects);
    $display("tb_epm_tracker: %0d scrub reads, %0d write-backs, %0d dropped, %0d clears",
             scrub_reads, scrub_writebacks, scrub_wb_dropped, clears_admitted);
    $display("TEST PASSED");
    $finish;
  end

endmodule
