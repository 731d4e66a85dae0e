// ============================================================================
// epm_host_port.sv  Host message port with clock crossings
// ============================================================================

module epm_host_port
  import epm_pkg::*;
#(
    parameter int LANES    = 1,
    parameter int HOSTS    = 1,
    parameter int LANE_BASE = 0,
    parameter bit SWITCHED = 1'b0
) (
    // ---- Host clock domain ----
    input  logic                     i_host_clk,
    input  logic                     i_host_rst_n,
    input  logic         [LANES-1:0] i_req_valid,
    input  epm_req_msg_t [LANES-1:0] i_req_msg,
    output logic         [LANES-1:0] o_req_credit_valid,
    output epm_credit_t  [LANES-1:0] o_req_credit,
    output logic         [LANES-1:0] o_rsp_valid,
    output epm_rsp_msg_t [LANES-1:0] o_rsp_msg,
    input  logic         [LANES-1:0] i_rsp_credit_valid,
    input  epm_host_t    [LANES-1:0] i_rsp_credit_host,
    output logic                     o_port_ready,

    // ---- Core clock domain ----
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_enable,
    input logic          [  HOST_ID_W:0] i_host_count,
    input epm_qos_host_t [MAX_HOSTS-1:0] i_qos_host,

    // Requests to the decoders, checks one cycle later
    output logic         [LANES-1:0] o_dec_valid,
    output epm_req_msg_t [LANES-1:0] o_dec_msg,
    output epm_status_e  [LANES-1:0] o_chk_status,

    // Responses and credits from the core
    input  epm_short_rsp_t  [    LANES-1:0]             i_dec_err,
    input  epm_short_rsp_t  [          1:0]             i_adm_rsp,
    input  epm_credit_evt_t [          1:0]             i_credit_evt,
    input  logic            [    LANES-1:0]             i_line_valid,
    input  epm_line_rsp_t   [    LANES-1:0]             i_line,
    output logic            [    LANES-1:0]             o_line_ready,
    input  logic            [MAX_HOSTS-1:0][HINT_W-1:0] i_hint,

    // Events to the core
    output epm_retire_evt_t [LANES-1:0] o_retire,
    output epm_lat_sample_t [LANES-1:0] o_lat,
    output epm_err_report_t [LANES-1:0] o_malformed,
    output logic                        o_protocol_err,

    // Port reset state
    output logic o_port_flush,
    output logic o_port_gen,
    input  logic i_old_busy
);

  localparam int HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam int LANE_IDX_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int BUF_SLOTS = SWITCHED ? RSPBUF_SWITCHED : RSPBUF_DIRECT;
  localparam int SLOT_W = $clog2(BUF_SLOTS);
  localparam int STAMP_W = $clog2(HOSTS * TAGS);
  localparam int CREDIT_W = $bits(i_qos_host[0].credits_lat);
  localparam int XING_DEPTH_LOG2 = 3;
  localparam int REQ_W = $bits(epm_req_msg_t);
  localparam int REQ_XING_W = REQ_W + 1;
  localparam int RSP_W = $bits(epm_rsp_msg_t);
  localparam int RETURN_W = $bits(epm_credit_t);
  localparam int FLUSH_HOLD = 4;
  localparam int HOLD_W = $clog2(FLUSH_HOLD + 1);

  // ---- Parameter checks ----
  if ((LANES != 1) && (LANES != 2)) begin : g_bad_lanes
    $error("epm_host_port: LANES must be 1 or 2");
  end
  if (SWITCHED ? (HOSTS != MAX_HOSTS) : (HOSTS != 1)) begin : g_bad_hosts
    $error("epm_host_port: HOSTS must be 1 in the direct build and MAX_HOSTS when switched");
  end

  // ---- Crossing signals ----
  logic         [LANES-1:0]                 req_push;
  logic         [LANES-1:0][REQ_XING_W-1:0] req_word;
  logic         [LANES-1:0]                 req_full;
  logic         [LANES-1:0]                 req_wr_ready;
  logic         [LANES-1:0]                 req_pop;
  logic         [LANES-1:0][REQ_XING_W-1:0] req_head_word;
  epm_req_msg_t [LANES-1:0]                 req_head;
  logic         [LANES-1:0]                 req_head_overrun;
  logic         [LANES-1:0]                 req_empty;
  logic         [LANES-1:0]                 req_rd_ready;

  logic         [LANES-1:0]                 return_push;
  epm_credit_t  [LANES-1:0]                 return_data;
  logic         [LANES-1:0]                 return_full;
  logic         [LANES-1:0]                 return_wr_ready;
  logic         [LANES-1:0]                 return_pop;
  epm_credit_t  [LANES-1:0]                 return_head;
  logic         [LANES-1:0]                 return_empty;
  logic         [LANES-1:0]                 return_rd_ready;

  logic         [LANES-1:0]                 rsp_push;
  epm_rsp_msg_t [LANES-1:0]                 rsp_data;
  logic         [LANES-1:0]                 rsp_full;
  logic         [LANES-1:0]                 rsp_wr_ready;
  logic         [LANES-1:0]                 rsp_pop;
  epm_rsp_msg_t [LANES-1:0]                 rsp_head;
  logic         [LANES-1:0]                 rsp_empty;
  logic         [LANES-1:0]                 rsp_rd_ready;

  logic         [LANES-1:0]                 grant_push;
  logic         [LANES-1:0]                 grant_full;
  logic         [LANES-1:0]                 grant_wr_ready;
  logic         [LANES-1:0]                 grant_pop;
  epm_host_t    [LANES-1:0]                 grant_head;
  logic         [LANES-1:0]                 grant_empty;
  logic         [LANES-1:0]                 grant_rd_ready;

  // ---- Host side ----
  logic                                     open_sync;
  logic                                     host_open;
  logic                                     port_ready_r;
  logic         [LANES-1:0]                 req_valid_r;
  epm_req_msg_t [LANES-1:0]                 req_msg_r;
  epm_host_t    [LANES-1:0]                 req_host;
  logic         [LANES-1:0]                 req_lat;
  logic         [LANES-1:0]                 req_overrun;
  logic         [LANES-1:0]                 grant_valid_r;
  epm_host_t    [LANES-1:0]                 grant_host_r;
  logic         [LANES-1:0]                 credit_valid_r;
  epm_credit_t  [LANES-1:0]                 credit_r;
  logic         [LANES-1:0]                 rsp_valid_r;
  epm_rsp_msg_t [LANES-1:0]                 rsp_msg_r;

  // The port is usable once the core side has opened and every crossing has
  // finished its flush on this side. Transfers sent while o_port_ready is low
  // are ignored.
  assign host_open = open_sync && (&req_wr_ready) && (&grant_wr_ready) && (&return_rd_ready) &&
      (&rsp_rd_ready);

  always_ff @(posedge i_host_clk) begin
    if (!i_host_rst_n) begin
      port_ready_r   <= 1'b0;
      req_valid_r    <= '0;
      grant_valid_r  <= '0;
      credit_valid_r <= '0;
      rsp_valid_r    <= '0;
    end else begin
      port_ready_r   <= host_open;
      req_valid_r    <= i_req_valid & {LANES{port_ready_r}};
      grant_valid_r  <= i_rsp_credit_valid & {LANES{port_ready_r}};
      credit_valid_r <= return_pop;
      rsp_valid_r    <= rsp_pop;
    end
  end

  always_ff @(posedge i_host_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_req_valid[l]) begin
        req_msg_r[l] <= i_req_msg[l];
      end
      if (i_rsp_credit_valid[l]) begin
        grant_host_r[l] <= i_rsp_credit_host[l];
      end
      if (return_pop[l]) begin
        credit_r[l] <= return_head[l];
      end
      if (rsp_pop[l]) begin
        rsp_msg_r[l] <= rsp_head[l];
      end
    end
  end

  // A message beyond the host's credits still crosses, marked as an overrun,
  // so that the core raises the protocol error and drops it.
  for (genvar l = 0; l < LANES; l++) begin : g_host_lane
    assign req_host[l]   = req_msg_r[l].host;
    assign req_lat[l]    = (req_msg_r[l].cls == CLASS_LAT);
    assign req_word[l]   = {req_overrun[l], req_msg_r[l]};
    assign req_push[l]   = req_valid_r[l] && host_open;
    assign grant_push[l] = grant_valid_r[l] && host_open;
    assign return_pop[l] = host_open && !return_empty[l];
    assign rsp_pop[l]    = host_open && !rsp_empty[l];
  end

  assign o_port_ready       = port_ready_r;
  assign o_req_credit_valid = credit_valid_r;
  assign o_req_credit       = credit_r;
  assign o_rsp_valid        = rsp_valid_r;
  assign o_rsp_msg          = rsp_msg_r;

  // ---- Clock crossings ----
  // The core side of every crossing is also held in reset while the core is
  // disabled, so that credits and responses of a closed port are flushed and
  // never reach the host after it opens again.
  // The core reset gates the registered enable directly, so the crossings see
  // the reset from the first edge and never run on the flop's power-up value.
  logic xing_rst_n_r;
  logic xing_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xing_rst_n_r <= 1'b0;
    end else begin
      xing_rst_n_r <= i_enable;
    end
  end

  assign xing_rst_n = i_rst_n && xing_rst_n_r;

  for (genvar l = 0; l < LANES; l++) begin : g_xing
    epm_cdc_fifo #(
        .WIDTH     (REQ_XING_W),
        .DEPTH_LOG2(XING_DEPTH_LOG2)
    ) u_req_xing (
        .i_wr_clk  (i_host_clk),
        .i_wr_rst_n(i_host_rst_n),
        .i_wr_push (req_push[l]),
        .i_wr_data (req_word[l]),
        .o_wr_full (req_full[l]),
        .o_wr_ready(req_wr_ready[l]),
        .i_rd_clk  (i_clk),
        .i_rd_rst_n(xing_rst_n),
        .i_rd_pop  (req_pop[l]),
        .o_rd_data (req_head_word[l]),
        .o_rd_empty(req_empty[l]),
        .o_rd_ready(req_rd_ready[l])
    );

    assign req_head[l]         = req_head_word[l][REQ_W-1:0];
    assign req_head_overrun[l] = req_head_word[l][REQ_W];

    epm_cdc_fifo #(
        .WIDTH     (HOST_ID_W),
        .DEPTH_LOG2(XING_DEPTH_LOG2)
    ) u_grant_xing (
        .i_wr_clk  (i_host_clk),
        .i_wr_rst_n(i_host_rst_n),
        .i_wr_push (grant_push[l]),
        .i_wr_data (grant_host_r[l]),
        .o_wr_full (grant_full[l]),
        .o_wr_ready(grant_wr_ready[l]),
        .i_rd_clk  (i_clk),
        .i_rd_rst_n(xing_rst_n),
        .i_rd_pop  (grant_pop[l]),
        .o_rd_data (grant_head[l]),
        .o_rd_empty(grant_empty[l]),
        .o_rd_ready(grant_rd_ready[l])
    );

    epm_cdc_fifo #(
        .WIDTH     (RETURN_W),
        .DEPTH_LOG2(XING_DEPTH_LOG2)
    ) u_return_xing (
        .i_wr_clk  (i_clk),
        .i_wr_rst_n(xing_rst_n),
        .i_wr_push (return_push[l]),
        .i_wr_data (return_data[l]),
        .o_wr_full (return_full[l]),
        .o_wr_ready(return_wr_ready[l]),
        .i_rd_clk  (i_host_clk),
        .i_rd_rst_n(i_host_rst_n),
        .i_rd_pop  (return_pop[l]),
        .o_rd_data (return_head[l]),
        .o_rd_empty(return_empty[l]),
        .o_rd_ready(return_rd_ready[l])
    );

    epm_cdc_fifo #(
        .WIDTH     (RSP_W),
        .DEPTH_LOG2(XING_DEPTH_LOG2)
    ) u_rsp_xing (
        .i_wr_clk  (i_clk),
        .i_wr_rst_n(xing_rst_n),
        .i_wr_push (rsp_push[l]),
        .i_wr_data (rsp_data[l]),
        .o_wr_full (rsp_full[l]),
        .o_wr_ready(rsp_wr_ready[l]),
        .i_rd_clk  (i_host_clk),
        .i_rd_rst_n(i_host_rst_n),
        .i_rd_pop  (rsp_pop[l]),
        .o_rd_data (rsp_head[l]),
        .o_rd_empty(rsp_empty[l]),
        .o_rd_ready(rsp_rd_ready[l])
    );
  end

  // ---- Port flush ----
  // A reset of either side shows up here as a crossing that is not ready. The
  // flush then lasts until every crossing has finished its handshake, the
  // tracker holds no entry of the old generation and the response buffer has
  // been emptied. The hold covers the cycles the tracker needs to see the new
  // generation before its busy flag can be trusted.
  logic              core_ready;
  logic              flush_r;
  logic              flush_nxt;
  logic              gen_r;
  logic [HOLD_W-1:0] hold_r;
  logic [HOLD_W-1:0] hold_nxt;
  logic              trigger;
  logic              open_start;
  logic              drain_busy;
  logic              buffer_busy;
  logic [ LANES-1:0] lane_busy;

  assign core_ready = (&req_rd_ready) && (&grant_rd_ready) && (&return_wr_ready) && (&rsp_wr_ready);
  assign trigger = !core_ready || !i_enable;
  assign drain_busy = buffer_busy || (|lane_busy);

  always_comb begin
    flush_nxt = flush_r;
    hold_nxt  = hold_r;
    if (trigger) begin
      flush_nxt = 1'b1;
      hold_nxt  = HOLD_W'(FLUSH_HOLD);
    end else begin
      if (hold_r != '0) begin
        hold_nxt = hold_r - 1'b1;
      end
      if ((hold_r == '0) && !i_old_busy && !drain_busy) begin
        flush_nxt = 1'b0;
      end
    end
  end

  assign open_start = flush_r && !flush_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b1;
      hold_r  <= HOLD_W'(FLUSH_HOLD);
      gen_r   <= 1'b0;
    end else begin
      flush_r <= flush_nxt;
      hold_r  <= hold_nxt;
      gen_r   <= gen_r ^ (flush_nxt && !flush_r);
    end
  end

  assign o_port_flush = flush_r;
  assign o_port_gen   = gen_r;

  // One stage more than the pointer synchronizers, so that the first credits
  // are waiting on the host side when the port becomes ready.
  epm_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0),
      .STAGES     (3)
  ) u_open_sync (
      .i_clk  (i_host_clk),
      .i_rst_n(i_host_rst_n),
      .i_data (!flush_r),
      .o_data (open_sync)
  );

  // ---- Core-side signals ----
  logic      [    LANES-1:0]                         use_valid;
  logic      [    LANES-1:0][  HOST_W-1:0]           use_host;
  logic      [    LANES-1:0]                         use_lat;
  logic      [    LANES-1:0]                         mark_valid;
  logic      [    LANES-1:0][  HOST_W-1:0]           mark_host;
  epm_tag_t  [    LANES-1:0]                         mark_tag;
  logic      [    LANES-1:0]                         mark_lat;
  logic      [    LANES-1:0]                         err_expect;
  logic      [    LANES-1:0]                         err_malformed;
  logic      [    LANES-1:0]                         err_lat;
  logic      [    LANES-1:0][  HOST_W-1:0]           err_host;
  epm_tag_t  [    LANES-1:0]                         err_tag;
  logic      [    LAT_W-1:0]                         now;
  logic      [    LANES-1:0]                         stamp_valid;
  logic      [    LANES-1:0][ STAMP_W-1:0]           stamp_addr;
  logic      [    LANES-1:0][   LAT_W-1:0]           stamp_time;

  logic      [    LANES-1:0][   HOSTS-1:0][TAGS-1:0] pending;
  logic      [    LANES-1:0][   HOSTS-1:0]           pending_lat;
  logic      [    LANES-1:0][   HOSTS-1:0]           pending_any;
  logic      [    HOSTS-1:0][    TAGS-1:0]           inflight;
  logic      [    HOSTS-1:0][    TAGS-1:0]           tag_lat;
  logic      [    HOSTS-1:0][    TAGS-1:0]           tag_error;
  logic      [    HOSTS-1:0][    TAGS-1:0]           tag_write;

  logic      [    LANES-1:0]                         take_valid;
  logic      [    LANES-1:0]                         take_short;
  logic      [    LANES-1:0][  HOST_W-1:0]           take_host;
  epm_tag_t  [    LANES-1:0]                         take_tag;
  logic      [    LANES-1:0]                         rsp_take_valid;
  logic      [    LANES-1:0][  HOST_W-1:0]           rsp_take_host;
  logic      [    LANES-1:0]                         error_return;
  logic      [    LANES-1:0][  HOST_W-1:0]           error_host;
  logic      [    LANES-1:0]                         error_lat;
  logic      [    LANES-1:0][   HOSTS-1:0]           rsp_credit_ok;
  logic      [    LANES-1:0]                         rsp_grant_valid;
  logic      [    LANES-1:0][  HOST_W-1:0]           rsp_grant_host;

  logic      [    LANES-1:0]                         line_cand_valid;
  logic      [    LANES-1:0]                         line_cand_lat;
  logic      [    LANES-1:0]                         line_cand_drop;
  logic      [    LANES-1:0][  SLOT_W-1:0]           line_cand_slot;
  logic      [    LANES-1:0][  HOST_W-1:0]           line_cand_host;
  epm_tag_t  [    LANES-1:0]                         line_cand_tag;
  logic      [    LANES-1:0]                         line_cand_poison;
  logic      [    LANES-1:0]                         line_take;
  logic      [    LANES-1:0]                         read_valid;
  logic      [    LANES-1:0]                         read_ram;
  logic      [    LANES-1:0][  SLOT_W-1:0]           read_slot;
  logic      [    LANES-1:0]                         read_grant;
  epm_line_t [    LANES-1:0]                         bank_data;
  logic      [    LANES-1:0]                         bypass_open;
  logic      [    LANES-1:0]                         bypass;

  logic      [MAX_HOSTS-1:0]                         lat_enable;
  logic      [MAX_HOSTS-1:0][CREDIT_W-1:0]           credits_lat;
  logic      [MAX_HOSTS-1:0][CREDIT_W-1:0]           credits_bw;

  for (genvar h = 0; h < MAX_HOSTS; h++) begin : g_qos
    assign lat_enable[h]  = i_qos_host[h].lat_enable;
    assign credits_lat[h] = i_qos_host[h].credits_lat;
    assign credits_bw[h]  = i_qos_host[h].credits_bw;
  end

  // ---- Request intake ----
  epm_host_ingress #(
      .LANES    (LANES),
      .HOSTS    (HOSTS),
      .LANE_BASE(LANE_BASE),
      .SWITCHED (SWITCHED)
  ) u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush_r),
      .i_host_count   (i_host_count),
      .i_lat_enable   (lat_enable),
      .i_req_empty    (req_empty),
      .i_req_msg      (req_head),
      .i_req_overrun  (req_head_overrun),
      .o_req_pop      (req_pop),
      .o_use_valid    (use_valid),
      .o_use_host     (use_host),
      .o_use_lat      (use_lat),
      .i_inflight     (inflight),
      .o_mark_valid   (mark_valid),
      .o_mark_host    (mark_host),
      .o_mark_tag     (mark_tag),
      .o_mark_lat     (mark_lat),
      .o_dec_valid    (o_dec_valid),
      .o_dec_msg      (o_dec_msg),
      .o_chk_status   (o_chk_status),
      .o_err_expect   (err_expect),
      .o_err_malformed(err_malformed),
      .o_err_lat      (err_lat),
      .o_err_host     (err_host),
      .o_err_tag      (err_tag),
      .o_now          (now),
      .o_stamp_valid  (stamp_valid),
      .o_stamp_addr   (stamp_addr),
      .o_stamp_time   (stamp_time),
      .o_malformed    (o_malformed),
      .o_protocol_err (o_protocol_err)
  );

  // ---- Credits ----
  for (genvar l = 0; l < LANES; l++) begin : g_grant
    assign grant_pop[l]       = !grant_empty[l];
    assign rsp_grant_valid[l] = !grant_empty[l] && !flush_r;
    assign rsp_grant_host[l]  = SWITCHED ? grant_head[l][HOST_W-1:0] : '0;
  end

  epm_host_credit #(
      .LANES    (LANES),
      .HOSTS    (HOSTS),
      .LANE_BASE(LANE_BASE),
      .SWITCHED (SWITCHED),
      .CREDIT_W (CREDIT_W)
  ) u_credit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (flush_r),
      .i_open_start      (open_start),
      .i_host_count      (i_host_count),
      .i_credits_lat     (credits_lat),
      .i_credits_bw      (credits_bw),
      .i_use_valid       (use_valid),
      .i_use_host        (use_host),
      .i_use_lat         (use_lat),
      .i_credit_evt      (i_credit_evt),
      .i_error_valid     (error_return),
      .i_error_host      (error_host),
      .i_error_lat       (error_lat),
      .i_return_full     (return_full),
      .o_return_push     (return_push),
      .o_return_data     (return_data),
      .i_rsp_credit_valid(rsp_grant_valid),
      .i_rsp_credit_host (rsp_grant_host),
      .i_rsp_take_valid  (rsp_take_valid),
      .i_rsp_take_host   (rsp_take_host),
      .o_rsp_credit_ok   (rsp_credit_ok),
      .i_host_clk        (i_host_clk),
      .i_host_rst_n      (i_host_rst_n),
      .i_host_ready      (port_ready_r),
      .i_shown_valid     (credit_valid_r),
      .i_shown           (credit_r),
      .i_msg_valid       (req_valid_r),
      .i_msg_host        (req_host),
      .i_msg_lat         (req_lat),
      .o_msg_overrun     (req_overrun)
  );

  // ---- Tag table ----
  logic     [1:0]                 short_valid;
  logic     [1:0][LANE_IDX_W-1:0] short_lane;
  logic     [1:0][    HOST_W-1:0] short_host;
  epm_tag_t [1:0]                 short_tag;
  logic     [1:0]                 short_error;
  logic     [1:0]                 short_write;

  for (genvar k = 0; k < 2; k++) begin : g_short
    assign short_valid[k] = i_adm_rsp[k].valid && !flush_r &&
        (int'(i_adm_rsp[k].lane) >= LANE_BASE) && (int'(i_adm_rsp[k].lane) < LANE_BASE + LANES);
    assign short_lane[k] = LANE_IDX_W'(int'(i_adm_rsp[k].lane) - LANE_BASE);
    assign short_host[k] = SWITCHED ? i_adm_rsp[k].host[HOST_W-1:0] : '0;
    assign short_tag[k] = i_adm_rsp[k].tag;
    assign short_error[k] = (i_adm_rsp[k].status != STS_OK);
    assign short_write[k] = (i_adm_rsp[k].opcode == OPC_WRITE);
  end

  epm_host_tags #(
      .LANES(LANES),
      .HOSTS(HOSTS)
  ) u_tags (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush_r),
      .i_mark_valid (mark_valid),
      .i_mark_host  (mark_host),
      .i_mark_tag   (mark_tag),
      .i_mark_lat   (mark_lat),
      .i_short_valid(short_valid),
      .i_short_lane (short_lane),
      .i_short_host (short_host),
      .i_short_tag  (short_tag),
      .i_short_error(short_error),
      .i_short_write(short_write),
      .i_take_valid (take_valid),
      .i_take_short (take_short),
      .i_take_host  (take_host),
      .i_take_tag   (take_tag),
      .o_pending    (pending),
      .o_pending_lat(pending_lat),
      .o_pending_any(pending_any),
      .o_inflight   (inflight),
      .o_lat        (tag_lat),
      .o_error      (tag_error),
      .o_write      (tag_write)
  );

  // ---- Response buffer ----
  epm_host_rsp_buf #(
      .LANES   (LANES),
      .HOSTS   (HOSTS),
      .SWITCHED(SWITCHED)
  ) u_rsp_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush_r),
      .i_line_valid (i_line_valid),
      .i_line       (i_line),
      .o_line_ready (o_line_ready),
      .i_inflight   (inflight),
      .i_credit_ok  (rsp_credit_ok),
      .i_bypass_open(bypass_open),
      .o_bypass     (bypass),
      .o_cand_valid (line_cand_valid),
      .o_cand_lat   (line_cand_lat),
      .o_cand_drop  (line_cand_drop),
      .o_cand_slot  (line_cand_slot),
      .o_cand_host  (line_cand_host),
      .o_cand_tag   (line_cand_tag),
      .o_cand_poison(line_cand_poison),
      .i_take       (line_take),
      .i_read_valid (read_valid),
      .i_read_ram   (read_ram),
      .i_read_slot  (read_slot),
      .o_read_grant (read_grant),
      .o_bank_data  (bank_data),
      .o_busy       (buffer_busy)
  );

  // ---- Response lanes ----
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    epm_host_rsp_lane #(
        .LANES    (LANES),
        .HOSTS    (HOSTS),
        .LANE_BASE(LANE_BASE),
        .SWITCHED (SWITCHED)
    ) u_rsp_lane (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_flush           (flush_r),
        .i_dec_err         (i_dec_err[l]),
        .i_err_expect      (err_expect[l]),
        .i_err_malformed   (err_malformed[l]),
        .i_err_lat         (err_lat[l]),
        .i_err_host        (err_host[l]),
        .i_err_tag         (err_tag[l]),
        .i_credit_ok       (rsp_credit_ok[l]),
        .i_credit_ahead    (rsp_credit_ok[(l+1)%LANES]),
        .i_pending         (pending[l]),
        .i_pending_lat     (pending_lat[l]),
        .i_pending_any     (pending_any[l]),
        .i_tag_lat         (tag_lat),
        .i_tag_error       (tag_error),
        .i_tag_write       (tag_write),
        .o_take_valid      (take_valid[l]),
        .o_take_short      (take_short[l]),
        .o_take_host       (take_host[l]),
        .o_take_tag        (take_tag[l]),
        .i_line_cand_valid (line_cand_valid[l]),
        .i_line_cand_lat   (line_cand_lat[l]),
        .i_line_cand_drop  (line_cand_drop[l]),
        .i_line_cand_slot  (line_cand_slot[l]),
        .i_line_cand_host  (line_cand_host[l]),
        .i_line_cand_tag   (line_cand_tag[l]),
        .i_line_cand_poison(line_cand_poison[l]),
        .o_line_take       (line_take[l]),
        .o_read_valid      (read_valid[l]),
        .o_read_ram        (read_ram[l]),
        .o_read_slot       (read_slot[l]),
        .i_read_grant      (read_grant[l]),
        .i_bank_data       (bank_data),
        .o_bypass_open     (bypass_open[l]),
        .i_bypass          (bypass[l]),
        .i_line            (i_line[l]),
        .o_rsp_take_valid  (rsp_take_valid[l]),
        .o_rsp_take_host   (rsp_take_host[l]),
        .o_error_return    (error_return[l]),
        .o_error_host      (error_host[l]),
        .o_error_lat       (error_lat[l]),
        .i_rsp_full        (rsp_full[l]),
        .o_rsp_push        (rsp_push[l]),
        .o_rsp_data        (rsp_data[l]),
        .i_hint            (i_hint),
        .i_now             (now),
        .i_stamp_valid     (stamp_valid[l]),
        .i_stamp_addr      (stamp_addr[l]),
        .i_stamp_time      (stamp_time[l]),
        .o_retire          (o_retire[l]),
        .o_lat             (o_lat[l]),
        .o_busy            (lane_busy[l])
    );
  end

  // ---- Inputs not used by every build ----
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{req_full, grant_full, grant_head};
    for (int h = 0; h < MAX_HOSTS; h++) begin
      unused_inputs ^= ^{i_qos_host[h].cap_mode, i_qos_host[h].token_rate,
                         i_qos_host[h].token_depth, i_qos_host[h].read_limit};
    end
    for (int k = 0; k < 2; k++) begin
      unused_inputs ^= ^{i_adm_rsp[k].host, i_adm_rsp[k].lane};
    end
  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_checks
    a_req_room :
    assert property (@(posedge i_host_clk) disable iff (!i_host_rst_n) req_push[l] |-> !req_full[l])
    else $error("epm_host_port: request crossing full, host sent faster than one message a cycle");

    a_grant_room :
    assert property (@(posedge i_host_clk) disable iff (!i_host_rst_n)
      grant_push[l] |-> !grant_full[l])
    else $error("epm_host_port: response credit crossing full");

    a_rsp_ready :
    assert property (@(posedge i_host_clk) disable iff (!i_host_rst_n)
      o_rsp_valid[l] |-> o_port_ready)
    else $error("epm_host_port: response while the port is not ready");

    a_credit_ready :
    assert property (@(posedge i_host_clk) disable iff (!i_host_rst_n)
      o_req_credit_valid[l] |-> o_port_ready)
    else $error("epm_host_port: credit while the port is not ready");

    a_no_decode_in_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(flush_r) |=> !o_dec_valid[l])
    else $error("epm_host_port: message passed on after the flush started");

    a_direct_line_host :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || SWITCHED)
      i_line_valid[l] |-> i_line[l].host == epm_host_t'(LANE_BASE))
    else $error("epm_host_port: line for another host");

    a_line_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || flush_r)
      i_line_valid[l] && !o_line_ready[l] |=> i_line_valid[l] && $stable(
        i_line[l]
    ))
    else $error("epm_host_port: line withdrawn or changed before it was taken");
  end

  a_gen_toggle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(gen_r) |-> $rose(flush_r))
  else $error("epm_host_port: generation changed outside the start of a flush");

  a_open_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      flush_r
  ) |-> core_ready && i_enable && !drain_busy)
  else $error("epm_host_port: port opened with a crossing flushing or responses left");

  a_port_known :
  assert property (@(posedge i_host_clk) disable iff (!i_host_rst_n) !$isunknown(
      {o_port_ready, o_rsp_valid, o_req_credit_valid}
  ))
  else $error("epm_host_port: host-side control unknown");
`endif

endmodule
