// ============================================================================
// epm_tracker_part.sv  Tracker partition of one subchannel
// ============================================================================

module epm_tracker_part
  import epm_pkg::*;
#(
    parameter int NLANES  = 4,
    parameter int ENTRIES = PART_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Admission stage B, and the recheck one cycle later
    input logic                        i_adm_valid,
    input logic                        i_adm_write,
    input epm_source_e                 i_adm_source,
    input epm_class_e                  i_adm_cls,
    input epm_lane_t                   i_adm_lane,
    input epm_host_t                   i_adm_host,
    input epm_tag_t                    i_adm_tag,
    input epm_dram_addr_t              i_adm_dram,
    input epm_line_t                   i_adm_data,
    input logic                        i_req_drop,
    input logic                        i_req_zero,
    input logic                        i_epoch,
    input logic           [NLANES-1:0] i_lane_gen,

    // Free entries
    output logic [ENTRY_W:0] o_free_read,
    output logic [ENTRY_W:0] o_free_write,

    // Scheduler queue
    output epm_sched_alloc_t                    o_sched_alloc,
    output logic             [PART_ENTRIES-1:0] o_wr_blocked,
    input  epm_col_issue_t                      i_col_issue,

    // Data path
    output epm_wb_write_t o_wb_write,
    output epm_local_rd_t o_local_rd,
    input  epm_slot_evt_t i_fwd_done,
    input  epm_slot_evt_t i_wr_data_done,

    // Read entry of the next line, looked up from its early index
    input  logic                        i_line_lookup,
    input  epm_entry_t                  i_line_lookup_index,
    input  logic                        i_line_free,
    output epm_entry_t                  o_line_index,
    output logic                        o_line_entry_valid,
    output logic                        o_line_scrub,
    output logic                        o_line_old,
    output logic           [NLANES-1:0] o_line_route,
    output epm_host_t                   o_line_host,
    output epm_tag_t                    o_line_tag,
    output epm_class_e                  o_line_cls,
    output epm_dram_addr_t              o_line_dram,

    // Drain and port status
    output logic [       1:0] o_epoch_live,
    output logic [NLANES-1:0] o_lane_old
);

  localparam int PIN_W = ENTRY_W + 1;
  localparam int LANE_INDEX_W = $clog2(NLANES);

  // ---- Read entries ----
  logic           [ENTRIES-1:0] read_valid_r;
  logic           [ENTRIES-1:0] read_needs_rd_r;
  logic           [ENTRIES-1:0] read_scrub_r;
  logic           [ENTRIES-1:0] read_gen_r;
  logic           [ENTRIES-1:0] read_epoch_r;
  epm_dram_addr_t               read_line_r      [ENTRIES];
  epm_lane_t                    read_lane_r      [ENTRIES];
  epm_host_t                    read_host_r      [ENTRIES];
  epm_tag_t                     read_tag_r       [ENTRIES];
  epm_class_e                   read_cls_r       [ENTRIES];
  logic           [ NLANES-1:0] read_route_r     [ENTRIES];

  // ---- Write entries ----
  logic           [ENTRIES-1:0] write_valid_r;
  logic           [ENTRIES-1:0] write_tail_r;
  logic           [ENTRIES-1:0] write_issued_r;
  logic           [ENTRIES-1:0] write_done_r;
  logic           [ENTRIES-1:0] write_waits_r;
  logic           [ENTRIES-1:0] write_host_r;
  logic           [ENTRIES-1:0] write_gen_r;
  logic           [ENTRIES-1:0] write_epoch_r;
  epm_dram_addr_t               write_line_r     [ENTRIES];
  epm_entry_t                   write_waits_for_r[ENTRIES];
  logic           [ENTRIES-1:0] write_war_r      [ENTRIES];
  logic           [  PIN_W-1:0] write_pins_r     [ENTRIES];
  epm_lane_t                    write_lane_r     [ENTRIES];

  // ---- Looked-up line entry ----
  epm_entry_t     line_index_r;
  logic           line_entry_valid_r;
  logic           line_scrub_r;
  logic           line_gen_r;
  logic           [NLANES-1:0] line_route_r;
  epm_host_t      line_host_r;
  epm_tag_t       line_tag_r;
  epm_class_e     line_cls_r;
  epm_dram_addr_t line_dram_r;

  // ---- Events ----
  logic           [ENTRIES-1:0] read_issue;
  logic           [ENTRIES-1:0] write_issue;
  logic           [ENTRIES-1:0] line_free;
  logic           [ENTRIES-1:0] fwd_done;
  logic           [ENTRIES-1:0] data_done;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_events
    logic issue;

    assign issue          = i_col_issue.valid && (int'(i_col_issue.index) == i);
    assign read_issue[i]  = issue && !i_col_issue.is_write;
    assign write_issue[i] = issue && i_col_issue.is_write;
    assign line_free[i]   = i_line_free && (int'(line_index_r) == i);
    assign fwd_done[i]    = i_fwd_done.valid && (int'(i_fwd_done.index) == i);
    assign data_done[i]   = i_wr_data_done.valid && (int'(i_wr_data_done.index) == i);
  end

  // ---- Write buffer slot ----
  // A write takes its slot and writes the buffer in stage B, before the
  // recheck, so that the recheck never reaches the buffer. A slot written for
  // a request that is then dropped stays free. The slot of the write waiting
  // in the request register is held out of the pick.
  logic       [ENTRIES-1:0] slot_taken_r;
  logic       [ENTRIES-1:0] slot_grant;
  epm_entry_t               slot_index;
  logic                     slot_found;
  logic                     reserve_read;
  logic                     reserve_write;

  epm_pick_first #(
      .N(ENTRIES)
  ) u_write_free (
      .i_req  (~write_valid_r & ~slot_taken_r),
      .o_grant(slot_grant),
      .o_index(slot_index),
      .o_valid(slot_found)
  );

  assign reserve_read  = i_adm_valid && !i_adm_write;
  assign reserve_write = i_adm_valid && i_adm_write;

  // ---- Request register ----
  // Allocation runs one cycle after stage B, from registered fields and the
  // recheck, which decides in that cycle whether the request is dropped and
  // whether a read is zero filled. The epoch and lane generation are sampled
  // in stage B.
  logic           req_valid_r;
  logic           req_write_r;
  epm_source_e    req_source_r;
  epm_class_e     req_cls_r;
  epm_lane_t      req_lane_r;
  epm_host_t      req_host_r;
  epm_tag_t       req_tag_r;
  epm_dram_addr_t req_line_r;
  logic           req_epoch_r;
  logic           req_gen_r;
  epm_entry_t     req_slot_r;
  logic           req_slot_found_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r      <= 1'b0;
      req_write_r      <= 1'b0;
      req_source_r     <= SRC_HOST;
      req_cls_r        <= CLASS_BW;
      req_lane_r       <= '0;
      req_host_r       <= '0;
      req_tag_r        <= '0;
      req_line_r       <= '0;
      req_epoch_r      <= 1'b0;
      req_gen_r        <= 1'b0;
      req_slot_r       <= '0;
      req_slot_found_r <= 1'b0;
      slot_taken_r     <= '0;
    end else begin
      req_valid_r      <= i_adm_valid;
      req_write_r      <= i_adm_write;
      req_source_r     <= i_adm_source;
      req_cls_r        <= i_adm_cls;
      req_lane_r       <= i_adm_lane;
      req_host_r       <= i_adm_host;
      req_tag_r        <= i_adm_tag;
      req_line_r       <= i_adm_dram;
      req_epoch_r      <= i_epoch;
      req_gen_r        <= i_lane_gen[i_adm_lane[LANE_INDEX_W-1:0]];
      req_slot_r       <= slot_index;
      req_slot_found_r <= slot_found;
      slot_taken_r     <= reserve_write ? slot_grant : '0;
    end
  end

  // ---- Free read entry ----
  logic       [ENTRIES-1:0] read_alloc_grant;
  epm_entry_t               read_alloc_index;
  logic                     read_alloc_found;

  epm_pick_first #(
      .N(ENTRIES)
  ) u_read_free (
      .i_req  (~read_valid_r),
      .o_grant(read_alloc_grant),
      .o_index(read_alloc_index),
      .o_valid(read_alloc_found)
  );

  // ---- Hazard compare ----
  epm_dram_addr_t               line;
  logic           [ENTRIES-1:0] read_match;
  logic           [ENTRIES-1:0] write_match;
  logic           [ENTRIES-1:0] tail;
  epm_entry_t                   tail_index;
  logic                         tail_pending;

  assign line = req_line_r;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_compare
    assign read_match[i]  = read_valid_r[i] && (read_line_r[i] == line);
    assign write_match[i] = write_valid_r[i] && (write_line_r[i] == line);
  end

  // The youngest write to a line holds the tail bit. It is still pending when
  // its WR has not issued, counting a WR issued in this cycle as issued.
  assign tail = write_match & write_tail_r;
  assign tail_pending = ((tail & ~write_issued_r & ~write_issue) != '0);

  always_comb begin
    tail_index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (tail[i]) begin
        tail_index = epm_entry_t'(i);
      end
    end
  end

  // ---- Allocation decision ----
  logic               admit_read;
  logic               admit_write;
  logic               read_zero;
  logic               read_forward;
  logic               read_to_dram;
  logic [ENTRIES-1:0] war_new;
  logic               host_source;

  assign host_source            = (req_source_r == SRC_HOST);
  assign admit_read             = req_valid_r && !req_write_r && !i_req_drop;
  assign admit_write            = req_valid_r && req_write_r && !i_req_drop;
  assign read_zero              = admit_read && i_req_zero;
  assign read_forward           = admit_read && !i_req_zero && tail_pending;
  assign read_to_dram           = admit_read && !i_req_zero && !tail_pending;

  // Only reads that will still issue a RD hold a later write back
  assign war_new                = read_match & read_needs_rd_r & ~read_issue;

  assign o_sched_alloc.valid    = read_to_dram || admit_write;
  assign o_sched_alloc.is_write = admit_write;
  assign o_sched_alloc.index    = admit_write ? req_slot_r : read_alloc_index;
  assign o_sched_alloc.dram     = line;
  assign o_sched_alloc.cls      = host_source ? req_cls_r : CLASS_BW;

  // Stage B, with the slot picked above
  assign o_wb_write.valid       = i_adm_valid && i_adm_write;
  assign o_wb_write.index       = slot_index;
  assign o_wb_write.data        = (i_adm_source == SRC_CLEAR) ? '0 : i_adm_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_local_rd <= '0;
    end else begin
      o_local_rd.valid       <= read_zero || read_forward;
      o_local_rd.zero        <= read_zero;
      o_local_rd.read_index  <= read_alloc_index;
      o_local_rd.write_index <= tail_index;
    end
  end

  // ---- Read entry update ----
  // A read keeps the one-hot lane its line goes to, none for a scrub read
  logic [ENTRIES-1:0] read_alloc;
  logic [ NLANES-1:0] req_route;

  for (genvar lane = 0; lane < NLANES; lane++) begin : g_req_route
    assign req_route[lane] = (req_source_r != SRC_SCRUB) && (int'(req_lane_r) == lane);
  end

  assign read_alloc = admit_read ? read_alloc_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r    <= '0;
      read_needs_rd_r <= '0;
    end else begin
      read_valid_r <= (read_valid_r & ~line_free) | read_alloc;
      read_needs_rd_r <= (read_needs_rd_r & ~read_issue) | (read_to_dram ? read_alloc_grant : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (read_alloc[i]) begin
        read_scrub_r[i] <= (req_source_r == SRC_SCRUB);
        read_gen_r[i]   <= req_gen_r;
        read_epoch_r[i] <= req_epoch_r;
        read_line_r[i]  <= line;
        read_lane_r[i]  <= req_lane_r;
        read_host_r[i]  <= req_host_r;
        read_tag_r[i]   <= req_tag_r;
        read_cls_r[i]   <= req_cls_r;
        read_route_r[i] <= req_route;
      end
    end
  end

  // ---- Write entry update ----
  logic [ENTRIES-1:0] write_alloc;
  logic [ENTRIES-1:0] write_valid_nxt;
  logic [ENTRIES-1:0] write_done_nxt;
  logic [ENTRIES-1:0] write_waits_nxt;
  logic [ENTRIES-1:0] write_war_nxt[ENTRIES];
  logic [PIN_W-1:0] write_pins_nxt[ENTRIES];
  logic [ENTRIES-1:0] freed_early;
  logic [ENTRIES-1:0] write_freed;
  logic [ENTRIES-1:0] pin;

  assign write_alloc = admit_write ? slot_taken_r : '0;
  assign pin         = read_forward ? tail : '0;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      write_done_nxt[i] = write_done_r[i] || data_done[i];
      write_pins_nxt[i] = write_pins_r[i] + PIN_W'(pin[i]) - PIN_W'(fwd_done[i]);
      write_war_nxt[i] = write_war_r[i] & ~read_issue;
      write_waits_nxt[i] = write_waits_r[i] && !write_issue[write_waits_for_r[i]];

      // A freed write has sent its data and no forward copy still reads it.
      // A write pinned in this cycle keeps at least one pin.
      freed_early[i] = write_valid_r[i] && write_done_nxt[i] &&
          ((write_pins_r[i] - PIN_W'(fwd_done[i])) == '0);
      write_freed[i] = freed_early[i] && !pin[i];
      write_valid_nxt[i] = (write_valid_r[i] && !write_freed[i]) || write_alloc[i];

      if (write_alloc[i]) begin
        write_done_nxt[i]  = 1'b0;
        write_pins_nxt[i]  = '0;
        write_war_nxt[i]   = war_new;
        write_waits_nxt[i] = tail_pending;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r  <= '0;
      write_tail_r   <= '0;
      write_issued_r <= '0;
      write_done_r   <= '0;
      write_waits_r  <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        write_war_r[i]  <= '0;
        write_pins_r[i] <= '0;
      end
    end else begin
      write_valid_r  <= write_valid_nxt;
      write_tail_r   <= ((write_tail_r & ~(admit_write ? tail : '0)) & ~write_freed) | write_alloc;
      write_issued_r <= (write_issued_r | write_issue) & ~write_alloc;
      write_done_r   <= write_done_nxt;
      write_waits_r  <= write_waits_nxt;
      for (int i = 0; i < ENTRIES; i++) begin
        write_war_r[i]  <= write_war_nxt[i];
        write_pins_r[i] <= write_pins_nxt[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (write_alloc[i]) begin
        write_host_r[i]      <= host_source;
        write_gen_r[i]       <= req_gen_r;
        write_epoch_r[i]     <= req_epoch_r;
        write_line_r[i]      <= line;
        write_waits_for_r[i] <= tail_index;
        write_lane_r[i]      <= req_lane_r;
      end
    end
  end

  // ---- Blocked writes ----
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_blocked <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        o_wr_blocked[i] <= write_valid_nxt[i] && (write_waits_nxt[i] || (write_war_nxt[i] != '0));
      end
    end
  end

  // ---- Free counts ----
  // An entry is counted as taken from stage B, a cycle before its allocation,
  // and given back in the allocation cycle if the recheck drops the request.
  // The read sums are formed from early signals, and the drop and the line
  // free only select among them.
  logic [ENTRY_W:0] free_read_r;
  logic [ENTRY_W:0] free_write_r;
  logic [ENTRY_W:0] read_kept;
  logic [ENTRY_W:0] read_returned;
  logic [ENTRY_W:0] read_returned_two;
  logic [ENTRY_W:0] write_freed_r;
  logic             write_pinned_r;
  logic             write_dropped_r;
  logic [ENTRY_W:0] write_back;
  logic [ENTRY_W:0] write_sum;
  logic             read_dropped;
  logic             write_dropped;

  assign read_dropped = req_valid_r && !req_write_r && i_req_drop;
  assign write_dropped = req_valid_r && req_write_r && i_req_drop;
  assign read_kept = reserve_read ? (free_read_r - 1'b1) : free_read_r;
  assign read_returned = reserve_read ? free_read_r : (free_read_r + 1'b1);
  assign read_returned_two = reserve_read ? (free_read_r + 1'b1) : (free_read_r + (ENTRY_W + 1)'(2));

  // Freed and dropped write entries are given back a cycle late, from
  // registered terms, so that the drop and the pin stay off the count adder.
  // The count to stage A then lags the free entries by a cycle, which only
  // holds a request back. Pin is one-hot, so at most one write counted in
  // the freed sum is kept.
  assign write_back = write_freed_r - (ENTRY_W + 1)'(write_pinned_r) +
      (ENTRY_W + 1)'(write_dropped_r);
  assign write_sum = free_write_r + write_back;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_read_r     <= (ENTRY_W + 1)'(ENTRIES);
      free_write_r    <= (ENTRY_W + 1)'(ENTRIES);
      write_freed_r   <= '0;
      write_pinned_r  <= 1'b0;
      write_dropped_r <= 1'b0;
    end else begin
      unique case ({i_line_free, read_dropped})
        2'b00:   free_read_r <= read_kept;
        2'b11:   free_read_r <= read_returned_two;
        default: free_read_r <= read_returned;
      endcase
      free_write_r    <= reserve_write ? (write_sum - 1'b1) : write_sum;
      write_freed_r   <= (ENTRY_W + 1)'($countones(freed_early));
      write_pinned_r  <= ((freed_early & pin) != '0);
      write_dropped_r <= write_dropped;
    end
  end

  assign o_free_read  = free_read_r;
  assign o_free_write = free_write_r;

  // ---- Line lookup ----
  // The entry is looked up from the early index and held until the next
  // lookup, which the data path offers only once the line has been taken.
  // The lane generations are compared when the line arrives, one per lane.
  logic [NLANES-1:0] line_current;
  logic [NLANES-1:0] lane_gen_r;
  logic [ENTRIES-1:0] read_old;

  // The generation is compared from a register, a cycle after the port
  // flips it. The port starts its flush in the cycle of the flip and takes
  // no line then, so an old line is dropped in the next cycle instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_gen_r <= '0;
    end else begin
      lane_gen_r <= i_lane_gen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_index_r       <= '0;
      line_entry_valid_r <= 1'b0;
      line_scrub_r       <= 1'b0;
      line_gen_r         <= 1'b0;
      line_route_r       <= '0;
    end else if (i_line_lookup) begin
      line_index_r       <= i_line_lookup_index;
      line_entry_valid_r <= read_valid_r[i_line_lookup_index];
      line_scrub_r       <= read_scrub_r[i_line_lookup_index];
      line_gen_r         <= read_gen_r[i_line_lookup_index];
      line_route_r       <= read_route_r[i_line_lookup_index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line_lookup) begin
      line_host_r <= read_host_r[i_line_lookup_index];
      line_tag_r  <= read_tag_r[i_line_lookup_index];
      line_cls_r  <= read_cls_r[i_line_lookup_index];
      line_dram_r <= read_line_r[i_line_lookup_index];
    end
  end

  assign line_current       = ~(lane_gen_r ^ {NLANES{line_gen_r}});

  assign o_line_index       = line_index_r;
  assign o_line_entry_valid = line_entry_valid_r;
  assign o_line_scrub       = line_scrub_r;
  assign o_line_old         = ((line_route_r & ~line_current) != '0);
  assign o_line_route       = line_route_r & line_current;
  assign o_line_host        = line_host_r;
  assign o_line_tag         = line_tag_r;
  assign o_line_cls         = line_cls_r;
  assign o_line_dram        = line_dram_r;

  // ---- Drain and port status ----
  for (genvar i = 0; i < ENTRIES; i++) begin : g_old
    assign read_old[i] = !read_scrub_r[i] &&
        (read_gen_r[i] != i_lane_gen[read_lane_r[i][LANE_INDEX_W-1:0]]);
  end

  // The request register counts like an entry
  logic req_lane_use;

  assign req_lane_use = req_write_r ? host_source : (req_source_r != SRC_SCRUB);

  always_comb begin
    o_epoch_live = '0;
    o_lane_old   = '0;
    if (req_valid_r && !i_req_drop) begin
      o_epoch_live[req_epoch_r] = 1'b1;
      if (req_lane_use && (req_gen_r != i_lane_gen[req_lane_r[LANE_INDEX_W-1:0]])) begin
        o_lane_old[req_lane_r[LANE_INDEX_W-1:0]] = 1'b1;
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (read_valid_r[i]) begin
        o_epoch_live[read_epoch_r[i]] = 1'b1;
        if (read_old[i]) begin
          o_lane_old[read_lane_r[i][LANE_INDEX_W-1:0]] = 1'b1;
        end
      end
      if (write_valid_r[i]) begin
        o_epoch_live[write_epoch_r[i]] = 1'b1;
        if (write_host_r[i] &&
            (write_gen_r[i] != i_lane_gen[write_lane_r[i][LANE_INDEX_W-1:0]])) begin
          o_lane_old[write_lane_r[i][LANE_INDEX_W-1:0]] = 1'b1;
        end
      end
    end
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_read_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit_read |-> read_alloc_found)
  else $error("epm_tracker_part: read admitted with no free read entry");

  a_write_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_write |-> slot_found)
  else $error("epm_tracker_part: write admitted with no free write entry");

  a_write_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_write |-> req_slot_found_r && !write_valid_r[req_slot_r] && slot_taken_r[req_slot_r])
  else $error("epm_tracker_part: write allocated to a live or unpicked slot");


  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_valid_r |-> $onehot0(tail))
  else $error("epm_tracker_part: more than one tail write for a line");

  a_pin_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pin
  ) && !(admit_write && (pin != '0)))
  else $error("epm_tracker_part: more than one write pinned in a cycle");

  a_read_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_col_issue.valid && !i_col_issue.is_write |->
      read_valid_r[i_col_issue.index] && read_needs_rd_r[i_col_issue.index])
  else $error("epm_tracker_part: RD for an entry that does not wait for one");

  a_write_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_col_issue.valid && i_col_issue.is_write |->
      write_valid_r[i_col_issue.index] && !write_issued_r[i_col_issue.index] &&
      !o_wr_blocked[i_col_issue.index])
  else $error("epm_tracker_part: WR for a blocked, issued or free write entry");

  a_data_done_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_data_done.valid |->
      write_valid_r[i_wr_data_done.index] && write_issued_r[i_wr_data_done.index] &&
      !write_done_r[i_wr_data_done.index])
  else $error("epm_tracker_part: write data done twice or before its WR");

  a_fwd_done_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_done.valid |->
      write_valid_r[i_fwd_done.index] && write_pins_r[i_fwd_done.index] != '0)
  else $error("epm_tracker_part: forward copy done for an unpinned write");

  a_line_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_free |-> read_valid_r[line_index_r] && !read_needs_rd_r[line_index_r])
  else $error("epm_tracker_part: read entry freed twice or before its RD");

  a_lookup_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_lookup |-> read_valid_r[i_line_lookup_index] && !read_alloc[i_line_lookup_index])
  else $error("epm_tracker_part: early index for a free read entry");

  a_free_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_read_r) == $countones(
      ~read_valid_r
  ) - int'(req_valid_r && !req_write_r))
  else $error("epm_tracker_part: free read count does not match the entries");

  a_free_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_write_r) + int'(write_back) ==
      $countones(
      ~write_valid_r
  ) - int'(req_valid_r && req_write_r))
  else $error("epm_tracker_part: free write count does not match the entries");

  // A wait that outlives the command it waits for is never cleared
  logic wait_stale;

  always_comb begin
    wait_stale = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (write_valid_r[i] && ((write_war_r[i] & ~read_needs_rd_r) != '0)) begin
        wait_stale = 1'b1;
      end
      if (write_valid_r[i] && write_waits_r[i] &&
          (!write_valid_r[write_waits_for_r[i]] || write_issued_r[write_waits_for_r[i]])) begin
        wait_stale = 1'b1;
      end
    end
  end

  a_waits_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wait_stale)
  else $error("epm_tracker_part: a write waits for a command that has already issued");

  a_tail_once_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) admit_write |-> $countones(
      write_match & ~write_freed & write_tail_r
  ) <= 1)
  else $error("epm_tracker_part: two live tails for one line");
`endif

endmodule
