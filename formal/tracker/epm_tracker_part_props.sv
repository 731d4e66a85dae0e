// ============================================================================
// epm_tracker_part_props.sv  Entry and same-line hazard properties
// ============================================================================

module epm_tracker_part_props
  import epm_pkg::*;
#(
    parameter int ENTRIES = PART_ENTRIES
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_adm_valid,
    input logic                         i_req_held,
    input logic                         i_adm_write,
    input logic                         i_adm_zero,
    input epm_dram_addr_t               i_adm_dram,
    input epm_lane_t                    i_adm_lane,
    input epm_host_t                    i_adm_host,
    input epm_tag_t                     i_adm_tag,
    input logic                         i_read_found,
    input epm_entry_t                   i_read_index,
    input logic                         i_write_found,
    input epm_entry_t                   i_write_index,
    input logic           [ENTRIES-1:0] i_read_valid,
    input logic           [ENTRIES-1:0] i_write_valid,
    input logic           [ENTRIES-1:0] i_write_freed,
    input logic           [  ENTRY_W:0] i_free_read,
    input logic           [  ENTRY_W:0] i_free_write,
    input logic                         i_read_forward,
    input epm_entry_t                   i_tail_index,
    input logic                         i_sched_read,
    input logic           [ENTRIES-1:0] i_wr_blocked,
    input epm_col_issue_t               i_col_issue,
    input logic                         i_copy_valid,
    input epm_entry_t                   i_copy_index,
    input epm_slot_evt_t                i_fwd_done,
    input logic                         i_line_free,
    input epm_entry_t                   i_line_index,
    input epm_lane_t                    i_line_lane,
    input epm_host_t                    i_line_host,
    input epm_tag_t                     i_line_tag
);

  localparam int PIN_COUNT_W = ENTRY_W + 1;

  // ---- Watch choice ----
  // The solver picks the requests to watch. Simulation watches the next
  // request as soon as the previous watch ended.
  logic pick_read;
  logic pick_write;

`ifdef FORMAL
  (* anyseq *)logic any_pick_read;
  (* anyseq *)logic any_pick_write;
  assign pick_read  = any_pick_read;
  assign pick_write = any_pick_write;
`else
  assign pick_read  = 1'b1;
  assign pick_write = 1'b1;
`endif

  logic admit_read;
  logic admit_write;
  logic read_issue;
  logic write_issue;

  assign admit_read  = i_adm_valid && !i_adm_write;
  assign admit_write = i_adm_valid && i_adm_write;
  assign read_issue  = i_col_issue.valid && !i_col_issue.is_write;
  assign write_issue = i_col_issue.valid && i_col_issue.is_write;

  // ---- Forward copies in flight ----
  // Counted from the local reads and the copies done, per write entry
  logic [ENTRIES-1:0][PIN_COUNT_W-1:0] pins_r;
  logic [ENTRIES-1:0][PIN_COUNT_W-1:0] pins_nxt;
  logic [ENTRIES-1:0]                  pinned;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_pins
    logic add;
    logic sub;

    assign add         = i_copy_valid && (int'(i_copy_index) == i);
    assign sub         = i_fwd_done.valid && (int'(i_fwd_done.index) == i);
    assign pins_nxt[i] = pins_r[i] + PIN_COUNT_W'(add) - PIN_COUNT_W'(sub);
    assign pinned[i]   = (pins_nxt[i] != '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) pins_r[i] <= '0;
      else pins_r[i] <= pins_nxt[i];
    end
  end

  // ---- Watched read ----
  // Its identity, whether its RD is still owed, and the first later write
  // to its line that was admitted while that RD was owed
  logic           read_watch_r;
  epm_entry_t     read_watch_index_r;
  epm_dram_addr_t read_watch_line_r;
  epm_lane_t      read_watch_lane_r;
  epm_host_t      read_watch_host_r;
  epm_tag_t       read_watch_tag_r;
  logic           read_watch_owes_r;
  logic           war_watch_r;
  epm_entry_t     war_watch_index_r;
  logic           read_watch_start;
  logic           read_watch_end;
  logic           read_watch_rd;

  assign read_watch_start = admit_read && i_read_found && pick_read && !read_watch_r;
  assign read_watch_end   = read_watch_r && i_line_free && (i_line_index == read_watch_index_r);
  assign read_watch_rd    = read_issue && (i_col_issue.index == read_watch_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_watch_r      <= 1'b0;
      read_watch_owes_r <= 1'b0;
      war_watch_r       <= 1'b0;
    end else if (read_watch_start) begin
      read_watch_r       <= 1'b1;
      read_watch_index_r <= i_read_index;
      read_watch_line_r  <= i_adm_dram;
      read_watch_lane_r  <= i_adm_lane;
      read_watch_host_r  <= i_adm_host;
      read_watch_tag_r   <= i_adm_tag;
      read_watch_owes_r  <= i_sched_read;
      war_watch_r        <= 1'b0;
    end else begin
      if (read_watch_end) read_watch_r <= 1'b0;
      if (read_watch_rd || read_watch_end) read_watch_owes_r <= 1'b0;
      if (read_watch_end) begin
        war_watch_r <= 1'b0;
      end else if (admit_write && i_write_found && !war_watch_r && read_watch_owes_r &&
                   !read_watch_rd && (i_adm_dram == read_watch_line_r)) begin
        war_watch_r       <= 1'b1;
        war_watch_index_r <= i_write_index;
      end
    end
  end

  // ---- Watched write ----
  // Its index and line, whether its WR issued, whether a younger write to its
  // line was admitted, and the first such write admitted before its WR
  logic           write_watch_r;
  epm_entry_t     write_watch_index_r;
  epm_dram_addr_t write_watch_line_r;
  logic           write_watch_sent_r;
  logic           write_watch_old_r;
  logic           waw_watch_r;
  epm_entry_t     waw_watch_index_r;
  logic           write_watch_start;
  logic           write_watch_wr;
  logic           write_watch_sent;
  logic           same_line_write;

  assign write_watch_start = admit_write && i_write_found && pick_write && !write_watch_r;
  assign write_watch_wr = write_issue && (i_col_issue.index == write_watch_index_r);
  assign write_watch_sent = write_watch_sent_r || write_watch_wr;
  assign same_line_write   = admit_write && i_write_found && write_watch_r &&
      (i_adm_dram == write_watch_line_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_watch_r <= 1'b0;
      waw_watch_r   <= 1'b0;
    end else if (write_watch_start) begin
      write_watch_r       <= 1'b1;
      write_watch_index_r <= i_write_index;
      write_watch_line_r  <= i_adm_dram;
      write_watch_sent_r  <= 1'b0;
      write_watch_old_r   <= 1'b0;
      waw_watch_r         <= 1'b0;
    end else if (write_watch_r) begin
      if (i_write_freed[write_watch_index_r]) begin
        write_watch_r <= 1'b0;
        waw_watch_r   <= 1'b0;
      end
      if (write_watch_wr) write_watch_sent_r <= 1'b1;
      if (same_line_write) begin
        write_watch_old_r <= 1'b1;
        if (!write_watch_old_r && !write_watch_sent) begin
          waw_watch_r       <= 1'b1;
          waw_watch_index_r <= i_write_index;
        end
      end
    end
  end

  // ---- Entries ----
  // Every admitted request finds a free entry of its kind
  p_read_entry :
  assert property (@(posedge i_clk) !i_rst_n || !admit_read || i_read_found);

  p_write_entry :
  assert property (@(posedge i_clk) !i_rst_n || !admit_write || i_write_found);

  // An entry in flight is never allocated again
  p_read_entry_free :
  assert property (@(posedge i_clk) !i_rst_n || !admit_read || !i_read_valid[i_read_index]);

  p_write_entry_free :
  assert property (@(posedge i_clk) !i_rst_n || !admit_write || !i_write_valid[i_write_index]);

  // The counts already leave out the request in the request register, which
  // the recheck may still drop
  p_free_read_count :
  assert property (@(posedge i_clk) !i_rst_n || (int'(i_free_read) == $countones(
      ~i_read_valid
  ) - int'(i_req_held && !i_adm_write)));

  p_free_write_count :
  assert property (@(posedge i_clk) !i_rst_n || (int'(i_free_write) == $countones(
      ~i_write_valid
  ) - int'(i_req_held && i_adm_write)));

  // A read entry stays live until its line is freed, and the line goes out
  // with the lane, host and tag of the read that took the entry
  p_read_live :
  assert property (@(posedge i_clk) !i_rst_n || !read_watch_r || i_read_valid[read_watch_index_r]);

  p_line_identity :
  assert property (@(posedge i_clk)
    !i_rst_n || !read_watch_end ||
    ((i_line_lane == read_watch_lane_r) && (i_line_host == read_watch_host_r) &&
     (i_line_tag == read_watch_tag_r)));

  // A write is never freed while a forward copy still reads its slot after
  // this cycle
  p_pinned_kept :
  assert property (@(posedge i_clk) !i_rst_n || ((i_write_freed & pinned) == '0));

  p_forward_source_live :
  assert property (@(posedge i_clk) !i_rst_n || !i_copy_valid || i_write_valid[i_copy_index]);

  // ---- Same-line hazards ----
  // A read of the watched line while the watched write is the youngest one
  // there takes that write's data if its WR has not issued, and goes to DRAM
  // behind the WR otherwise.
  logic youngest_read;

  assign youngest_read = write_watch_r && !write_watch_old_r && admit_read && !i_adm_zero &&
      (i_adm_dram == write_watch_line_r);

  p_raw_forward :
  assert property (@(posedge i_clk)
    !i_rst_n || !youngest_read || write_watch_sent ||
    (i_read_forward && (i_tail_index == write_watch_index_r)));

  p_raw_dram :
  assert property (@(posedge i_clk)
    !i_rst_n || !youngest_read || !write_watch_sent || !i_read_forward);

  // A younger write to the line holds its WR until the watched write's WR
  p_waw_blocked :
  assert property (@(posedge i_clk)
    !i_rst_n || !waw_watch_r || write_watch_sent_r || !i_write_valid[waw_watch_index_r] ||
    i_wr_blocked[waw_watch_index_r]);

  // A younger write to the line holds its WR until the watched read's RD
  p_war_blocked :
  assert property (@(posedge i_clk)
    !i_rst_n || !war_watch_r || !read_watch_owes_r || !i_write_valid[war_watch_index_r] ||
    i_wr_blocked[war_watch_index_r]);

  // ---- Reach ----
  // Each watched case must occur within the depth, or the checks above hold
  // vacuously. A write allocated in the cycle its line's watched read issues
  // its RD is the case that needs the same-cycle issue bypass.
`ifdef FORMAL
  c_raw_forward :
  cover property (@(posedge i_clk) i_rst_n && youngest_read && !write_watch_sent && i_read_forward);

  c_raw_dram :
  cover property (@(posedge i_clk) i_rst_n && youngest_read && write_watch_sent);

  c_line_freed :
  cover property (@(posedge i_clk) i_rst_n && read_watch_end);

  c_waw_blocked :
  cover property (@(posedge i_clk)
    i_rst_n && waw_watch_r && !write_watch_sent_r && i_write_valid[waw_watch_index_r] &&
    i_wr_blocked[waw_watch_index_r]);

  c_war_blocked :
  cover property (@(posedge i_clk)
    i_rst_n && war_watch_r && read_watch_owes_r && i_write_valid[war_watch_index_r] &&
    i_wr_blocked[war_watch_index_r]);

  c_write_at_rd :
  cover property (@(posedge i_clk)
    i_rst_n && admit_write && i_write_found && read_watch_owes_r && read_watch_rd &&
    (i_adm_dram == read_watch_line_r));
`endif

endmodule
