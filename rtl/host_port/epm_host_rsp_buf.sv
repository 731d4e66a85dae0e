// ============================================================================
// epm_host_rsp_buf.sv  Read response line buffer with free list
// ============================================================================

module epm_host_rsp_buf
  import epm_pkg::*;
#(
    parameter  int LANES       = 1,
    parameter  int HOSTS       = 1,
    parameter  bit SWITCHED    = 1'b0,
    localparam int HOST_W      = (HOSTS > 1) ? $clog2(HOSTS) : 1,
    localparam int LANE_IDX_W  = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int BUF_SLOTS   = SWITCHED ? RSPBUF_SWITCHED : RSPBUF_DIRECT,
    localparam int SLOT_W      = $clog2(BUF_SLOTS),
    localparam int BANK_SLOTS  = BUF_SLOTS / LANES,
    localparam int BANK_SLOT_W = $clog2(BANK_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Lines from the tracker
    input  logic          [LANES-1:0] i_line_valid,
    input  epm_line_rsp_t [LANES-1:0] i_line,
    output logic          [LANES-1:0] o_line_ready,

    // Tag and credit state
    input logic [HOSTS-1:0][ TAGS-1:0] i_inflight,
    input logic [LANES-1:0][HOSTS-1:0] i_credit_ok,

    // Straight path into an idle response crossing
    input  logic [LANES-1:0] i_bypass_open,
    output logic [LANES-1:0] o_bypass,

    // Line candidate of each lane
    output logic     [LANES-1:0]             o_cand_valid,
    output logic     [LANES-1:0]             o_cand_lat,
    output logic     [LANES-1:0]             o_cand_drop,
    output logic     [LANES-1:0][SLOT_W-1:0] o_cand_slot,
    output logic     [LANES-1:0][HOST_W-1:0] o_cand_host,
    output epm_tag_t [LANES-1:0]             o_cand_tag,
    output logic     [LANES-1:0]             o_cand_poison,
    input  logic     [LANES-1:0]             i_take,

    // Bank reads, which also free the slot
    input  logic      [LANES-1:0]             i_read_valid,
    input  logic      [LANES-1:0]             i_read_ram,
    input  logic      [LANES-1:0][SLOT_W-1:0] i_read_slot,
    output logic      [LANES-1:0]             o_read_grant,
    output epm_line_t [LANES-1:0]             o_bank_data,

    output logic o_busy
);

  // ---- Parameter checks ----
  if ((LANES != 1) && (LANES != 2)) begin : g_bad_lanes
    $error("epm_host_rsp_buf: LANES must be 1 or 2");
  end

  // ---- Slot state ----
  logic     [BUF_SLOTS-1:0]                  pending_r;
  logic     [BUF_SLOTS-1:0]                  pending_nxt;
  logic     [BUF_SLOTS-1:0]                  free_r;
  logic     [BUF_SLOTS-1:0]                  free_nxt;
  logic     [BUF_SLOTS-1:0][ LANE_IDX_W-1:0] lane_r;
  logic     [BUF_SLOTS-1:0][     HOST_W-1:0] host_r;
  epm_tag_t [BUF_SLOTS-1:0]                  tag_r;
  logic     [BUF_SLOTS-1:0]                  lat_r;
  logic     [BUF_SLOTS-1:0]                  poison_r;
  logic     [BUF_SLOTS-1:0]                  drop_r;

  // ---- Free slot per bank ----
  logic     [    LANES-1:0][BANK_SLOT_W-1:0] free_index;
  logic     [    LANES-1:0]                  free_any;

  for (genvar b = 0; b < LANES; b++) begin : g_free
    logic [BANK_SLOTS-1:0] unused_grant;

    epm_pick_first #(
        .N(BANK_SLOTS)
    ) u_pick_free (
        .i_req  (free_r[b*BANK_SLOTS+:BANK_SLOTS]),
        .o_grant(unused_grant),
        .o_index(free_index[b]),
        .o_valid(free_any[b])
    );
  end

  // ---- Arrival ----
  // Each lane writes its own bank while it has room and borrows the other bank
  // when it is full. A borrowing lane waits while the owner writes.
  logic [LANES-1:0][    HOST_W-1:0] line_host;
  logic [LANES-1:0][LANE_IDX_W-1:0] target;
  logic [LANES-1:0]                 line_drop;
  logic [LANES-1:0]                 accept;
  logic [LANES-1:0]                 write;
  logic [LANES-1:0][    SLOT_W-1:0] write_slot;

  for (genvar l = 0; l < LANES; l++) begin : g_arrive
    assign line_host[l] = SWITCHED ? i_line[l].host[HOST_W-1:0] : '0;
    assign line_drop[l] = !i_inflight[line_host[l]][i_line[l].tag];

    if (LANES == 1) begin : g_one
      assign target[l]       = '0;
      assign o_line_ready[l] = !i_flush && free_any[0];
      assign write_slot[l]   = free_index[0];
    end else begin : g_two
      localparam int OTHER = 1 - l;

      assign target[l] = free_any[l] ? 1'(l) : 1'(OTHER);
      assign o_line_ready[l] = !i_flush && (free_any[l] || (free_any[OTHER] && !i_line_valid[OTHER]));
      assign write_slot[l] = {target[l], free_index[target[l]]};
    end

    assign o_bypass[l] = i_line_valid[l] && o_line_ready[l] && i_bypass_open[l] && !line_drop[l] &&
        i_credit_ok[l][line_host[l]];
    assign accept[l] = i_line_valid[l] && o_line_ready[l];
    assign write[l] = accept[l] && !o_bypass[l];
  end

  // ---- Slot updates ----
  logic [LANES-1:0][BUF_SLOTS-1:0] cand_grant;

  always_comb begin
    pending_nxt = pending_r;
    free_nxt    = free_r;
    for (int l = 0; l < LANES; l++) begin
      if (i_take[l]) begin
        pending_nxt = pending_nxt & ~cand_grant[l];
      end
      if (o_read_grant[l]) begin
        free_nxt[i_read_slot[l]] = 1'b1;
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (write[l]) begin
        pending_nxt[write_slot[l]] = 1'b1;
        free_nxt[write_slot[l]]    = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      free_r    <= '1;
    end else begin
      pending_r <= pending_nxt;
      free_r    <= free_nxt;
    end
  end

  // Slot fields are written on every accepted line, as the bank RAM is
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (accept[l]) begin
        lane_r[write_slot[l]]   <= LANE_IDX_W'(l);
        host_r[write_slot[l]]   <= line_host[l];
        tag_r[write_slot[l]]    <= i_line[l].tag;
        lat_r[write_slot[l]]    <= (i_line[l].cls == CLASS_LAT);
        poison_r[write_slot[l]] <= i_line[l].poison;
        drop_r[write_slot[l]]   <= line_drop[l];
      end
    end
  end

  // ---- Candidates ----
  // A line needs a response credit of its host. A line to be dropped, and every
  // line while the port flushes, needs none and goes ahead of the latency class.
  for (genvar l = 0; l < LANES; l++) begin : g_cand
    logic [BUF_SLOTS-1:0] eligible;
    logic [BUF_SLOTS-1:0] first;
    logic [BUF_SLOTS-1:0] first_grant;
    logic [BUF_SLOTS-1:0] all_grant;
    logic [   SLOT_W-1:0] first_index;
    logic [   SLOT_W-1:0] all_index;
    logic                 first_valid;
    logic                 all_valid;

    always_comb begin
      for (int s = 0; s < BUF_SLOTS; s++) begin
        logic mine;
        logic discard;

        mine        = pending_r[s] && ((LANES == 1) || (lane_r[s] == LANE_IDX_W'(l)));
        discard     = drop_r[s] || i_flush;
        eligible[s] = mine && (discard || i_credit_ok[l][host_r[s]]);
        first[s]    = eligible[s] && (discard || lat_r[s]);
      end
    end

    epm_rr_arb #(
        .N(BUF_SLOTS)
    ) u_arb_first (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (first),
        .i_advance    (i_take[l] && first_valid),
        .o_grant      (first_grant),
        .o_grant_index(first_index),
        .o_grant_valid(first_valid)
    );

    epm_rr_arb #(
        .N(BUF_SLOTS)
    ) u_arb_all (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (eligible),
        .i_advance    (i_take[l] && !first_valid),
        .o_grant      (all_grant),
        .o_grant_index(all_index),
        .o_grant_valid(all_valid)
    );

    // The slot fields are gathered with the one-hot grant rather than read
    // through its index, which keeps the encode off the path to the take.
    assign o_cand_valid[l] = all_valid;
    assign o_cand_lat[l]   = first_valid;
    assign o_cand_slot[l]  = first_valid ? first_index : all_index;
    assign cand_grant[l]   = first_valid ? first_grant : all_grant;

    always_comb begin
      logic drop;

      drop             = 1'b0;
      o_cand_host[l]   = '0;
      o_cand_tag[l]    = '0;
      o_cand_poison[l] = 1'b0;
      for (int s = 0; s < BUF_SLOTS; s++) begin
        drop             = drop | (cand_grant[l][s] & drop_r[s]);
        o_cand_host[l]   = o_cand_host[l] | ({HOST_W{cand_grant[l][s]}} & host_r[s]);
        o_cand_tag[l]    = o_cand_tag[l] | ({TAG_W{cand_grant[l][s]}} & tag_r[s]);
        o_cand_poison[l] = o_cand_poison[l] | (cand_grant[l][s] & poison_r[s]);
      end
      o_cand_drop[l] = drop || i_flush;
    end
  end

  // ---- Bank reads ----
  // Both lanes may read one bank in a cycle only when a lane has borrowed it.
  // The owner goes first and the borrower retries.
  logic [LANES-1:0][LANE_IDX_W-1:0] read_bank;

  for (genvar l = 0; l < LANES; l++) begin : g_read
    if (LANES == 1) begin : g_one
      assign read_bank[l]    = '0;
      assign o_read_grant[l] = i_read_valid[l];
    end else begin : g_two
      localparam int OTHER = 1 - l;
      logic clash;

      assign read_bank[l] = i_read_slot[l][SLOT_W-1];
      assign clash = i_read_ram[l] && i_read_valid[OTHER] && i_read_ram[OTHER] &&
          (read_bank[OTHER] == read_bank[l]) && (read_bank[l] == 1'(OTHER));
      assign o_read_grant[l] = i_read_valid[l] && !clash;
    end
  end

  // ---- Bank RAMs ----
  // Every accepted line is written at the free slot of its bank, bypassed or
  // not, so the tag lookup behind the bypass stays off the RAM inputs. A
  // bypassed line leaves its slot free.
  for (genvar b = 0; b < LANES; b++) begin : g_bank
    logic                        wr_en;
    logic      [BANK_SLOT_W-1:0] wr_addr;
    epm_line_t                   wr_data;
    logic                        rd_en;
    logic      [BANK_SLOT_W-1:0] rd_addr;

    always_comb begin
      wr_en   = 1'b0;
      wr_addr = free_index[b];
      wr_data = i_line[0].data;
      rd_en   = 1'b0;
      rd_addr = '0;
      for (int l = 0; l < LANES; l++) begin
        if (accept[l] && (target[l] == LANE_IDX_W'(b))) begin
          wr_en   = 1'b1;
          wr_data = i_line[l].data;
        end
        if (o_read_grant[l] && i_read_ram[l] && (read_bank[l] == LANE_IDX_W'(b))) begin
          rd_en   = 1'b1;
          rd_addr = i_read_slot[l][BANK_SLOT_W-1:0];
        end
      end
    end

    epm_ram_1r1w #(
        .WIDTH(LINE_BITS),
        .DEPTH(BANK_SLOTS)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(o_bank_data[b])
    );
  end

  assign o_busy = !(&free_r);

  // ---- Assertions ----
`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_checks
    a_cand_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cand_valid[l] |-> $onehot(
        cand_grant[l]
    ) && cand_grant[l][o_cand_slot[l]])
    else $error("epm_host_rsp_buf: candidate grant does not match its slot");

    a_take_candidate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[l] |-> o_cand_valid[l])
    else $error("epm_host_rsp_buf: line taken without a candidate");

    a_read_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_valid[l] |-> !free_r[i_read_slot[l]] && !pending_r[i_read_slot[l]])
    else $error("epm_host_rsp_buf: read of a slot that is free or not yet taken");

    a_write_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) accept[l] |-> free_r[write_slot[l]])
    else $error("epm_host_rsp_buf: line written into an allocated slot");

    a_no_line_in_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !o_line_ready[l])
    else $error("epm_host_rsp_buf: line accepted while the port flushes");

    a_line_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_line_valid[l]))
    else $error("epm_host_rsp_buf: line valid unknown");
  end

  if (LANES == 2) begin : g_pair_checks
    a_one_write_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &write |-> target[0] != target[1])
    else $error("epm_host_rsp_buf: two lines written into one bank");

    a_one_read_per_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&(o_read_grant & i_read_ram)) |-> read_bank[0] != read_bank[1])
    else $error("epm_host_rsp_buf: two reads of one bank");
  end

  a_pending_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & free_r) == '0)
  else $error("epm_host_rsp_buf: pending line in a free slot");
`endif

endmodule
