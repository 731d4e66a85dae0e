// ============================================================================
// epm_host_rsp_lane.sv  Response selection and send pipeline of one lane
// ============================================================================

module epm_host_rsp_lane
  import epm_pkg::*;
#(
    parameter  int LANES      = 1,
    parameter  int HOSTS      = 1,
    parameter  int LANE_BASE  = 0,
    parameter  bit SWITCHED   = 1'b0,
    localparam int HOST_W     = (HOSTS > 1) ? $clog2(HOSTS) : 1,
    localparam int LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1,
    localparam int BUF_SLOTS  = SWITCHED ? RSPBUF_SWITCHED : RSPBUF_DIRECT,
    localparam int SLOT_W     = $clog2(BUF_SLOTS),
    localparam int ERRORS     = SWITCHED ? POOL_SWITCHED : POOL_DIRECT,
    localparam int ERROR_W    = $clog2(ERRORS),
    localparam int STAMP_W    = $clog2(HOSTS * TAGS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Decoder error with the state of its message
    input epm_short_rsp_t              i_dec_err,
    input logic                        i_err_expect,
    input logic                        i_err_malformed,
    input logic                        i_err_lat,
    input logic           [HOST_W-1:0] i_err_host,
    input epm_tag_t                    i_err_tag,

    // Response credits as this lane sees them, and as it will see them in
    // the next cycle unless a response is taken in this one
    input logic [HOSTS-1:0] i_credit_ok,
    input logic [HOSTS-1:0] i_credit_ahead,

    // Tag table
    input  logic     [ HOSTS-1:0][TAGS-1:0] i_pending,
    input  logic     [ HOSTS-1:0]           i_pending_lat,
    input  logic     [ HOSTS-1:0]           i_pending_any,
    input  logic     [ HOSTS-1:0][TAGS-1:0] i_tag_lat,
    input  logic     [ HOSTS-1:0][TAGS-1:0] i_tag_error,
    input  logic     [ HOSTS-1:0][TAGS-1:0] i_tag_write,
    output logic                            o_take_valid,
    output logic                            o_take_short,
    output logic     [HOST_W-1:0]           o_take_host,
    output epm_tag_t                        o_take_tag,

    // Response buffer
    input  logic                       i_line_cand_valid,
    input  logic                       i_line_cand_lat,
    input  logic                       i_line_cand_drop,
    input  logic          [SLOT_W-1:0] i_line_cand_slot,
    input  logic          [HOST_W-1:0] i_line_cand_host,
    input  epm_tag_t                   i_line_cand_tag,
    input  logic                       i_line_cand_poison,
    output logic                       o_line_take,
    output logic                       o_read_valid,
    output logic                       o_read_ram,
    output logic          [SLOT_W-1:0] o_read_slot,
    input  logic                       i_read_grant,
    input  epm_line_t     [ LANES-1:0] i_bank_data,
    output logic                       o_bypass_open,
    input  logic                       i_bypass,
    input  epm_line_rsp_t              i_line,

    // Credit use and returns
    output logic              o_rsp_take_valid,
    output logic [HOST_W-1:0] o_rsp_take_host,
    output logic              o_error_return,
    output logic [HOST_W-1:0] o_error_host,
    output logic              o_error_lat,

    // Response crossing, write side
    input  logic         i_rsp_full,
    output logic         o_rsp_push,
    output epm_rsp_msg_t o_rsp_data,

    input logic [MAX_HOSTS-1:0][HINT_W-1:0] i_hint,

    // Arrival times of reads
    input logic [  LAT_W-1:0] i_now,
    input logic               i_stamp_valid,
    input logic [STAMP_W-1:0] i_stamp_addr,
    input logic [  LAT_W-1:0] i_stamp_time,

    output epm_retire_evt_t o_retire,
    output epm_lat_sample_t o_lat,
    output logic            o_busy
);

  // ---- Entry kinds and categories ----
  localparam logic [1:0] KIND_SHORT = 2'd0;
  localparam logic [1:0] KIND_LINE = 2'd1;
  localparam logic [1:0] KIND_DROP = 2'd2;

  localparam int CAT_LINE = 0;
  localparam int CAT_SHORT = 1;
  localparam int CAT_ERROR = 2;
  localparam int CATS = 3;

  // ---- Host index and ID ----
  function automatic logic [HOST_W-1:0] host_index(epm_host_t host);
    logic unused_bits;
    unused_bits = ^host;
    return SWITCHED ? host[HOST_W-1:0] : '0;
  endfunction

  function automatic epm_host_t host_id(logic [HOST_W-1:0] index);
    return SWITCHED ? epm_host_t'(index) : epm_host_t'(LANE_BASE);
  endfunction

  function automatic logic [STAMP_W-1:0] stamp_addr(logic [HOST_W-1:0] host, epm_tag_t tag);
    return (HOSTS > 1) ? STAMP_W'({host, tag}) : STAMP_W'(tag);
  endfunction

  // ---- Pipeline control ----
  logic                               pick_enable;
  logic                               take;
  logic                               s1_advance;
  logic                               s2_free;

  // ---- Error store ----
  // Holds decoder errors until their host has a response credit. Each holds a
  // request credit, so the pool size bounds the store.
  logic     [ ERRORS-1:0]             error_valid_r;
  logic     [ ERRORS-1:0]             error_valid_nxt;
  logic     [ ERRORS-1:0][HOST_W-1:0] error_host_r;
  epm_tag_t [ ERRORS-1:0]             error_tag_r;
  logic     [ ERRORS-1:0][ OPC_W-1:0] error_opcode_r;
  logic     [ ERRORS-1:0]             error_malformed_r;
  logic     [ ERRORS-1:0]             error_lat_r;
  logic     [ ERRORS-1:0]             error_eligible;
  logic     [ ERRORS-1:0]             error_first;
  logic     [ ERRORS-1:0]             unused_free_grant;
  logic     [ ERRORS-1:0]             unused_error_first_grant;
  logic     [ ERRORS-1:0]             unused_error_all_grant;
  logic     [ERROR_W-1:0]             error_free_index;
  logic                               error_free_any;
  logic     [ERROR_W-1:0]             error_first_index;
  logic     [ERROR_W-1:0]             error_all_index;
  logic                               error_first_valid;
  logic                               error_all_valid;
  logic     [ERROR_W-1:0]             error_sel;
  logic                               error_store;
  logic                               error_take;

  epm_pick_first #(
      .N(ERRORS)
  ) u_pick_error_free (
      .i_req  (~error_valid_r),
      .o_grant(unused_free_grant),
      .o_index(error_free_index),
      .o_valid(error_free_any)
  );

  assign error_store = i_dec_err.valid && !i_flush;

  for (genvar e = 0; e < ERRORS; e++) begin : g_error_eligible
    assign error_eligible[e] = error_valid_r[e] && i_credit_ok[error_host_r[e]] && !i_flush;
    assign error_first[e]    = error_eligible[e] && error_lat_r[e];
  end

  epm_rr_arb #(
      .N(ERRORS)
  ) u_arb_error_first (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (error_first),
      .i_advance    (error_take && error_first_valid),
      .o_grant      (unused_error_first_grant),
      .o_grant_index(error_first_index),
      .o_grant_valid(error_first_valid)
  );

  epm_rr_arb #(
      .N(ERRORS)
  ) u_arb_error_all (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (error_eligible),
      .i_advance    (error_take && !error_first_valid),
      .o_grant      (unused_error_all_grant),
      .o_grant_index(error_all_index),
      .o_grant_valid(error_all_valid)
  );

  assign error_sel = error_first_valid ? error_first_index : error_all_index;

  always_comb begin
    error_valid_nxt = error_valid_r;
    if (error_take) begin
      error_valid_nxt[error_sel] = 1'b0;
    end
    if (error_store) begin
      error_valid_nxt[error_free_index] = 1'b1;
    end
    if (i_flush) begin
      error_valid_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= '0;
    end else begin
      error_valid_r <= error_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (error_store) begin
      error_host_r[error_free_index]      <= i_err_host;
      error_tag_r[error_free_index]       <= i_dec_err.tag;
      error_opcode_r[error_free_index]    <= i_dec_err.opcode;
      error_malformed_r[error_free_index] <= i_err_malformed;
      error_lat_r[error_free_index]       <= i_err_lat;
    end
  end

  // ---- Short responses ----
  // A host is chosen first, then a tag of that host.
  logic     [ HOSTS-1:0] host_first;
  logic     [ HOSTS-1:0] host_all;
  logic                  host_first_valid;
  logic                  host_all_valid;
  logic                  host_ready;
  logic                  lat_hold;
  logic     [HOST_W-1:0] host_sel;
  logic     [  TAGS-1:0] row_all;
  logic     [  TAGS-1:0] row_first;
  logic     [  TAGS-1:0] unused_tag_first_grant;
  logic     [  TAGS-1:0] unused_tag_all_grant;
  logic     [ TAG_W-1:0] tag_first_index;
  logic     [ TAG_W-1:0] tag_all_index;
  logic                  tag_first_valid;
  logic                  tag_all_valid;
  epm_tag_t              short_tag;
  logic                  short_valid;
  logic                  short_take;

  if (HOSTS > 1) begin : g_host_arb
    // The host is chosen a cycle ahead from the pending bits of this cycle and
    // registered, so that the tag pick starts from a register and the credit
    // views stay off it. The choice reads the view of the lane's role in the
    // next cycle, because a host holding one credit is seen on a lane only
    // every other cycle. Takes of this cycle are not in that view, so the
    // chosen host's view is read again in the cycle the host is used, and a
    // host chosen without a credit left picks nothing.
    logic [ HOSTS-1:0] host_lat_now;
    logic [ HOSTS-1:0] host_any_now;
    logic [ HOSTS-1:0] unused_host_first_grant;
    logic [ HOSTS-1:0] unused_host_all_grant;
    logic [HOST_W-1:0] host_first_index;
    logic [HOST_W-1:0] host_all_index;
    logic              host_valid_r;
    logic [HOST_W-1:0] host_sel_r;
    logic              unused_summaries;

    for (genvar h = 0; h < HOSTS; h++) begin : g_host_now
      assign host_lat_now[h] = |(i_pending[h] & i_tag_lat[h]);
      assign host_any_now[h] = |i_pending[h];
    end

    assign host_first = host_lat_now & i_credit_ahead;
    assign host_all   = host_any_now & i_credit_ahead;

    epm_rr_arb #(
        .N(HOSTS)
    ) u_arb_host_first (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (host_first),
        .i_advance    (short_take && host_first_valid),
        .o_grant      (unused_host_first_grant),
        .o_grant_index(host_first_index),
        .o_grant_valid(host_first_valid)
    );

    epm_rr_arb #(
        .N(HOSTS)
    ) u_arb_host_all (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_req        (host_all),
        .i_advance    (short_take && !host_first_valid),
        .o_grant      (unused_host_all_grant),
        .o_grant_index(host_all_index),
        .o_grant_valid(host_all_valid)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        host_valid_r <= 1'b0;
      end else begin
        host_valid_r <= host_all_valid && !i_flush;
      end
    end

    always_ff @(posedge i_clk) begin
      if (host_all_valid) begin
        host_sel_r <= host_first_valid ? host_first_index : host_all_index;
      end
    end

    assign host_sel         = host_sel_r;
    assign host_ready       = host_valid_r && i_credit_ok[host_sel_r];

    // A latency-class short response that has a credit now but is not yet
    // chosen holds back every bandwidth-class pick and the bypass for the
    // cycle, so the lag of the host choice never lets a bandwidth-class
    // response go first.
    assign lat_hold         = |(host_lat_now & i_credit_ok);
    assign unused_summaries = ^{i_pending_lat, i_pending_any};
  end else begin : g_host_one
    logic unused_ahead;

    assign unused_ahead     = ^i_credit_ahead;
    assign host_first       = i_pending_lat & i_credit_ok;
    assign host_all         = i_pending_any & i_credit_ok;
    assign host_first_valid = host_first[0];
    assign host_all_valid   = host_all[0];
    assign host_ready       = host_all_valid;
    assign host_sel         = '0;
    assign lat_hold         = 1'b0;
  end

  assign row_all   = host_ready ? i_pending[host_sel] : '0;
  assign row_first = row_all & i_tag_lat[host_sel];

  epm_rr_arb #(
      .N(TAGS)
  ) u_arb_tag_first (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (row_first),
      .i_advance    (short_take && tag_first_valid),
      .o_grant      (unused_tag_first_grant),
      .o_grant_index(tag_first_index),
      .o_grant_valid(tag_first_valid)
  );

  epm_rr_arb #(
      .N(TAGS)
  ) u_arb_tag_all (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (row_all),
      .i_advance    (short_take && !tag_first_valid),
      .o_grant      (unused_tag_all_grant),
      .o_grant_index(tag_all_index),
      .o_grant_valid(tag_all_valid)
  );

  assign short_tag   = tag_first_valid ? tag_first_index : tag_all_index;
  assign short_valid = tag_all_valid && !i_flush;

  // ---- Category choice ----
  // Latency-class candidates of any category go first. Within a class the
  // categories take turns.
  logic [CATS-1:0] cat_valid;
  logic [CATS-1:0] cat_first;
  logic [CATS-1:0] unused_cat_first_grant;
  logic [CATS-1:0] unused_cat_all_grant;
  logic [     1:0] cat_first_index;
  logic [     1:0] cat_all_index;
  logic            cat_first_valid;
  logic            cat_all_valid;
  logic [     1:0] cat_sel;

  assign cat_valid[CAT_LINE]  = i_line_cand_valid;
  assign cat_valid[CAT_SHORT] = short_valid;
  assign cat_valid[CAT_ERROR] = error_all_valid;
  assign cat_first[CAT_LINE]  = i_line_cand_valid && i_line_cand_lat;
  assign cat_first[CAT_SHORT] = short_valid && tag_first_valid;
  assign cat_first[CAT_ERROR] = error_first_valid;

  epm_rr_arb #(
      .N(CATS)
  ) u_arb_cat_first (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (cat_first),
      .i_advance    (take && cat_first_valid),
      .o_grant      (unused_cat_first_grant),
      .o_grant_index(cat_first_index),
      .o_grant_valid(cat_first_valid)
  );

  epm_rr_arb #(
      .N(CATS)
  ) u_arb_cat_all (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (cat_valid),
      .i_advance    (take && !cat_first_valid),
      .o_grant      (unused_cat_all_grant),
      .o_grant_index(cat_all_index),
      .o_grant_valid(cat_all_valid)
  );

  assign cat_sel     = cat_first_valid ? cat_first_index : cat_all_index;
  assign take        = pick_enable && cat_all_valid && (cat_first_valid || !lat_hold);
  assign o_line_take = take && (cat_sel == 2'(CAT_LINE));
  assign short_take  = take && (cat_sel == 2'(CAT_SHORT));
  assign error_take  = take && (cat_sel == 2'(CAT_ERROR));

  // ---- Taken response ----
  logic        [       1:0] pick_kind;
  logic        [ OPC_W-1:0] pick_opcode;
  epm_status_e              pick_status;
  logic                     pick_poison;
  logic        [HOST_W-1:0] pick_host;
  epm_tag_t                 pick_tag;
  logic                     pick_marked;
  logic        [HOST_W-1:0] line_host;

  assign line_host = host_index(i_line.host);

  always_comb begin
    pick_kind   = KIND_SHORT;
    pick_opcode = OPC_READ;
    pick_status = STS_OK;
    pick_poison = 1'b0;
    pick_host   = host_sel;
    pick_tag    = short_tag;
    pick_marked = 1'b1;
    unique case (cat_sel)
      2'(CAT_LINE): begin
        pick_kind   = i_line_cand_drop ? KIND_DROP : KIND_LINE;
        pick_poison = i_line_cand_poison;
        pick_host   = i_line_cand_host;
        pick_tag    = i_line_cand_tag;
        pick_marked = !i_line_cand_drop;
      end
      2'(CAT_SHORT): begin
        pick_opcode = i_tag_write[host_sel][short_tag] ? OPC_WRITE : OPC_READ;
        pick_status = i_tag_error[host_sel][short_tag] ? STS_ACCESS : STS_OK;
      end
      2'(CAT_ERROR): begin
        pick_opcode = error_opcode_r[error_sel];
        pick_status = error_malformed_r[error_sel] ? STS_MALFORMED : STS_ACCESS;
        pick_host   = error_host_r[error_sel];
        pick_tag    = error_tag_r[error_sel];
        pick_marked = !error_malformed_r[error_sel];
      end
      default: ;
    endcase
  end

  // The in-flight tag clears when the response is taken, because the host
  // cannot reuse the tag before the response reaches it.
  assign o_take_valid     = (take && pick_marked) || i_bypass;
  assign o_take_short     = short_take;
  assign o_take_host      = i_bypass ? line_host : pick_host;
  assign o_take_tag       = i_bypass ? i_line.tag : pick_tag;
  assign o_rsp_take_valid = (take && (pick_kind != KIND_DROP)) || i_bypass;
  assign o_rsp_take_host  = o_take_host;
  assign o_error_return   = error_take;
  assign o_error_host     = error_host_r[error_sel];
  assign o_error_lat      = error_lat_r[error_sel];

  // ---- Stage 1, slot read ----
  logic                     s1_valid_r;
  logic        [       1:0] s1_kind_r;
  logic        [SLOT_W-1:0] s1_slot_r;
  logic        [ OPC_W-1:0] s1_opcode_r;
  epm_status_e              s1_status_r;
  logic                     s1_poison_r;
  logic        [HOST_W-1:0] s1_host_r;
  epm_tag_t                 s1_tag_r;
  logic                     s1_slot_use;

  assign pick_enable  = !s1_valid_r || s1_advance;
  assign s1_slot_use  = (s1_kind_r != KIND_SHORT);
  assign o_read_valid = s1_valid_r && s2_free && s1_slot_use;
  assign o_read_ram   = (s1_kind_r == KIND_LINE);
  assign o_read_slot  = s1_slot_r;
  assign s1_advance   = s1_valid_r && s2_free && (!s1_slot_use || i_read_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (take) begin
      s1_valid_r <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_kind_r   <= pick_kind;
      s1_slot_r   <= i_line_cand_slot;
      s1_opcode_r <= pick_opcode;
      s1_status_r <= pick_status;
      s1_poison_r <= pick_poison;
      s1_host_r   <= pick_host;
      s1_tag_r    <= pick_tag;
    end
  end

  // ---- Stage 2, push ----
  logic                         s2_valid_r;
  logic        [           1:0] s2_kind_r;
  logic        [LANE_IDX_W-1:0] s2_bank_r;
  logic        [     OPC_W-1:0] s2_opcode_r;
  epm_status_e                  s2_status_r;
  logic                         s2_poison_r;
  logic        [    HOST_W-1:0] s2_host_r;
  epm_tag_t                     s2_tag_r;
  epm_line_t                    s2_data;
  logic                         s2_discard;
  logic                         s2_push;
  logic                         s2_done;

  assign s2_discard = (s2_kind_r == KIND_DROP) || i_flush;
  assign s2_push    = s2_valid_r && !s2_discard && !i_rsp_full;
  assign s2_done    = s2_valid_r && (s2_discard || !i_rsp_full);
  assign s2_free    = !s2_valid_r || s2_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s1_advance) begin
      s2_valid_r <= 1'b1;
    end else if (s2_done) begin
      s2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_advance) begin
      s2_kind_r   <= s1_kind_r;
      s2_bank_r   <= (LANES > 1) ? LANE_IDX_W'(s1_slot_r[SLOT_W-1]) : '0;
      s2_opcode_r <= s1_opcode_r;
      s2_status_r <= s1_status_r;
      s2_poison_r <= s1_poison_r;
      s2_host_r   <= s1_host_r;
      s2_tag_r    <= s1_tag_r;
    end
  end

  // A line waiting for room keeps its data in a register, because the other
  // lane may read the same bank and replace the RAM output.
  if (LANES > 1) begin : g_hold
    logic      held_r;
    epm_line_t hold_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r <= 1'b0;
      end else if (s1_advance || s2_done) begin
        held_r <= 1'b0;
      end else if (s2_valid_r) begin
        held_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (s2_valid_r && !s2_done && !held_r) begin
        hold_r <= i_bank_data[s2_bank_r];
      end
    end

    assign s2_data = held_r ? hold_r : i_bank_data[s2_bank_r];
  end else begin : g_no_hold
    assign s2_data = i_bank_data[0];
  end

  // ---- Push ----
  assign o_bypass_open = !i_flush && !s1_valid_r && !s2_valid_r && !cat_all_valid && !lat_hold &&
      !i_rsp_full;
  assign o_rsp_push = s2_push || i_bypass;

  always_comb begin
    o_rsp_data = '0;
    if (i_bypass) begin
      o_rsp_data.opcode = OPC_READ;
      o_rsp_data.host   = host_id(line_host);
      o_rsp_data.tag    = i_line.tag;
      o_rsp_data.status = STS_OK;
      o_rsp_data.poison = i_line.poison;
      o_rsp_data.hint   = i_hint[host_id(line_host)];
      o_rsp_data.data   = i_line.data;
    end else begin
      o_rsp_data.opcode = s2_opcode_r;
      o_rsp_data.host   = host_id(s2_host_r);
      o_rsp_data.tag    = s2_tag_r;
      o_rsp_data.status = s2_status_r;
      o_rsp_data.poison = s2_poison_r;
      o_rsp_data.hint   = i_hint[host_id(s2_host_r)];
      o_rsp_data.data   = (s2_kind_r == KIND_LINE) ? s2_data : '0;
    end
  end

  // ---- Retire ----
  epm_retire_evt_t retire_nxt;

  always_comb begin
    retire_nxt.valid = (s2_done && (s2_kind_r != KIND_SHORT)) || i_bypass;
    retire_nxt.host  = i_bypass ? host_id(line_host) : host_id(s2_host_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_retire <= '0;
    end else begin
      o_retire <= retire_nxt;
    end
  end

  // ---- Latency samples ----
  logic                    lat_start;
  logic      [STAMP_W-1:0] lat_addr;
  logic      [  LAT_W-1:0] stamp_time;
  logic                    lat_valid_r;
  epm_host_t               lat_host_r;
  logic      [  LAT_W-1:0] lat_now_r;

  assign lat_start = (s2_push && (s2_kind_r == KIND_LINE)) || i_bypass;
  assign lat_addr  = i_bypass ? stamp_addr(line_host, i_line.tag) : stamp_addr(s2_host_r, s2_tag_r);

  epm_ram_1r1w #(
      .WIDTH(LAT_W),
      .DEPTH(HOSTS * TAGS)
  ) u_stamp_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_stamp_valid),
      .i_wr_addr(i_stamp_addr),
      .i_wr_data(i_stamp_time),
      .i_rd_en  (lat_start),
      .i_rd_addr(lat_addr),
      .o_rd_data(stamp_time)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_valid_r <= 1'b0;
      o_lat       <= '0;
    end else begin
      lat_valid_r  <= lat_start;
      o_lat.valid  <= lat_valid_r;
      o_lat.host   <= lat_host_r;
      o_lat.cycles <= lat_now_r - stamp_time;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lat_start) begin
      lat_host_r <= i_bypass ? host_id(line_host) : host_id(s2_host_r);
      lat_now_r  <= i_now;
    end
  end

  assign o_busy = s1_valid_r || s2_valid_r;

  // ---- Inputs not used by every build ----
  logic unused_inputs;

  assign unused_inputs = ^{i_dec_err.lane, i_dec_err.host, i_dec_err.status, i_line.cls, i_hint,
                           host_first_valid, s2_bank_r};

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_error_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_err.valid |-> i_err_expect && (i_dec_err.tag == i_err_tag) &&
        (host_index(
      i_dec_err.host
  ) == i_err_host))
  else $error("epm_host_rsp_lane: decoder error does not match the message two cycles back");

  a_error_malformed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_err_malformed |-> i_dec_err.valid && (i_dec_err.status == STS_MALFORMED))
  else $error("epm_host_rsp_lane: malformed message without a malformed error");

  a_error_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_err.valid && !i_err_malformed |-> i_dec_err.status == STS_ACCESS)
  else $error("epm_host_rsp_lane: decoder error of a checked message is not ACCESS");

  a_error_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_store |-> error_free_any)
  else $error("epm_host_rsp_lane: error store overflow, request credits exceed the pool");

  a_bypass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bypass |-> !take && !s2_valid_r)
  else $error("epm_host_rsp_lane: bypass line collides with a queued response");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_push |-> !i_rsp_full && !i_flush)
  else $error("epm_host_rsp_lane: push into a full or flushing response crossing");

  a_take_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_take_valid |-> i_credit_ok[o_rsp_take_host])
  else $error("epm_host_rsp_lane: response taken for a host without a credit");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {s1_valid_r, s2_valid_r, take, o_rsp_push, i_bypass}
  ))
  else $error("epm_host_rsp_lane: control state unknown");
`endif

endmodule
