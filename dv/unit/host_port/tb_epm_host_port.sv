// ============================================================================
// tb_epm_host_port.sv  Host port test with behavioural host and core
// ============================================================================

module tb_epm_host_port
  import epm_pkg::*;
  import epm_tb_util_pkg::epm_rng;
#(
    parameter bit SWITCHED = 1'b0
);

  localparam int LANES = SWITCHED ? SWITCHED_LANES : 1;
  localparam int HOSTS = SWITCHED ? MAX_HOSTS : 1;
  localparam int LANE_BASE = SWITCHED ? 0 : 2;
  localparam int HOST_COUNT = SWITCHED ? 14 : 1;
  localparam int CORE_HALF = 833;
  localparam int HOST_HALF = 1000;
  localparam int CORE_PERIOD = 2 * CORE_HALF;
  localparam int HOST_PERIOD = 2 * HOST_HALF;
  localparam int RSP_SLOTS = 6;
  localparam int QUARANTINE = 1000;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  localparam int OUT_OK = 0;
  localparam int OUT_DEC_ACCESS = 1;
  localparam int OUT_ADM_ACCESS = 2;
  localparam int OUT_POISON = 3;

  localparam int KIND_WRITE_OK = 0;
  localparam int KIND_ADM_ACCESS = 1;
  localparam int KIND_LINE = 2;

  // The seed comes from +seed=N, so a new seed needs no rebuild
  int     seed = 7;
  epm_rng host_rng;
  epm_rng core_rng;
  epm_rng ctrl_rng;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    host_rng = new(seed * 3 + 1);
    core_rng = new(seed * 5 + 2);
    ctrl_rng = new(seed * 7 + 3);
  end

  // ---- Clocks ----
  logic core_clk;
  logic host_clk;

  initial begin
    core_clk = 1'b0;
    forever #CORE_HALF core_clk = ~core_clk;
  end

  // The host clock starts at a seed-dependent phase
  int host_offset = 7;

  initial begin
    void'($value$plusargs("seed=%d", host_offset));
    host_offset = 377 + host_offset % 500;
    host_clk = 1'b0;
    #1;
    repeat (host_offset - 1) #1;
    forever #HOST_HALF host_clk = ~host_clk;
  end

  longint                                      core_cycle = 0;
  longint                                      host_cycle = 0;

  // ---- DUT ----
  logic                                        host_rst_n;
  logic            [    LANES-1:0]             req_valid = '0;
  epm_req_msg_t    [    LANES-1:0]             req_msg;
  logic            [    LANES-1:0]             req_credit_valid;
  epm_credit_t     [    LANES-1:0]             req_credit;
  logic            [    LANES-1:0]             rsp_valid;
  epm_rsp_msg_t    [    LANES-1:0]             rsp_msg;
  logic            [    LANES-1:0]             rsp_credit_valid = '0;
  epm_host_t       [    LANES-1:0]             rsp_credit_host;
  logic                                        port_ready;
  logic                                        core_rst_n;
  logic                                        enable;
  logic            [  HOST_ID_W:0]             host_count;
  epm_qos_host_t   [MAX_HOSTS-1:0]             qos_host;
  logic            [    LANES-1:0]             dec_valid;
  epm_req_msg_t    [    LANES-1:0]             dec_msg;
  epm_status_e     [    LANES-1:0]             chk_status;
  epm_short_rsp_t  [    LANES-1:0]             dec_err;
  epm_short_rsp_t  [          1:0]             adm_rsp;
  epm_credit_evt_t [          1:0]             credit_evt;
  logic            [    LANES-1:0]             line_valid;
  epm_line_rsp_t   [    LANES-1:0]             line;
  logic            [    LANES-1:0]             line_ready;
  logic            [MAX_HOSTS-1:0][HINT_W-1:0] hint;
  epm_retire_evt_t [    LANES-1:0]             retire;
  epm_lat_sample_t [    LANES-1:0]             lat_sample;
  epm_err_report_t [    LANES-1:0]             malformed;
  logic                                        protocol_err;
  logic                                        port_flush;
  logic                                        port_gen;
  logic                                        old_busy;

  epm_host_port #(
      .LANES    (LANES),
      .HOSTS    (HOSTS),
      .LANE_BASE(LANE_BASE),
      .SWITCHED (SWITCHED)
  ) u_dut (
      .i_host_clk        (host_clk),
      .i_host_rst_n      (host_rst_n),
      .i_req_valid       (req_valid),
      .i_req_msg         (req_msg),
      .o_req_credit_valid(req_credit_valid),
      .o_req_credit      (req_credit),
      .o_rsp_valid       (rsp_valid),
      .o_rsp_msg         (rsp_msg),
      .i_rsp_credit_valid(rsp_credit_valid),
      .i_rsp_credit_host (rsp_credit_host),
      .o_port_ready      (port_ready),
      .i_clk             (core_clk),
      .i_rst_n           (core_rst_n),
      .i_enable          (enable),
      .i_host_count      (host_count),
      .i_qos_host        (qos_host),
      .o_dec_valid       (dec_valid),
      .o_dec_msg         (dec_msg),
      .o_chk_status      (chk_status),
      .i_dec_err         (dec_err),
      .i_adm_rsp         (adm_rsp),
      .i_credit_evt      (credit_evt),
      .i_line_valid      (line_valid),
      .i_line            (line),
      .o_line_ready      (line_ready),
      .i_hint            (hint),
      .o_retire          (retire),
      .o_lat             (lat_sample),
      .o_malformed       (malformed),
      .o_protocol_err    (protocol_err),
      .o_port_flush      (port_flush),
      .o_port_gen        (port_gen),
      .i_old_busy        (old_busy)
  );

  // ---- Host IDs and line data ----
  function automatic int tb_host_index(epm_host_t id);
    return SWITCHED ? int'(id) : 0;
  endfunction

  function automatic epm_host_t tb_host_id(int index);
    return SWITCHED ? epm_host_t'(index) : epm_host_t'(LANE_BASE);
  endfunction

  function automatic epm_line_t line_data(int uid);
    epm_line_t data;
    for (int k = 0; k < 16; k++) begin
      data[32*k+:32] = 32'(uid) * 32'h9E37_79B1 + 32'(k) * 32'h7F4A_7C15;
    end
    return data;
  endfunction

  function automatic int uid_of(epm_req_msg_t msg);
    return int'(msg.addr[31:0]);
  endfunction

  function automatic int outcome_of(epm_req_msg_t msg);
    return int'(msg.addr[35:32]);
  endfunction

  // ---- Configuration ----
  logic [MAX_HOSTS-1:0] cfg_lat_enable;
  int                   cfg_credits_lat[MAX_HOSTS];
  int                   cfg_credits_bw [MAX_HOSTS];
  int                   cfg_read_limit [MAX_HOSTS];

  initial begin
    for (int h = 0; h < MAX_HOSTS; h++) begin
      if (SWITCHED) begin
        cfg_lat_enable[h]  = (h < 10);
        cfg_credits_lat[h] = (h < 11) ? 1 : 0;
        cfg_credits_bw[h]  = (h < HOST_COUNT) ? 3 : 1;
        // Limits sum to 256, the response buffer size
        cfg_read_limit[h]  = (h < 8) ? 16 : (h < 10) ? 48 : (h < HOST_COUNT) ? 8 : 0;
      end else begin
        // Other ports' settings differ, so a wrong index shows up as wrong credits
        cfg_lat_enable[h]  = (h == LANE_BASE);
        cfg_credits_lat[h] = (h == LANE_BASE) ? 8 : 2;
        cfg_credits_bw[h]  = (h == LANE_BASE) ? 24 : 3;
        cfg_read_limit[h]  = (h == LANE_BASE) ? 128 : 4;
      end
    end
  end

  // The port opens first with every host counted, so that the hosts past
  // HOST_COUNT hold credits once the count is lowered
  int count_now = SWITCHED ? MAX_HOSTS : HOST_COUNT;

  always_comb begin
    host_count = (HOST_ID_W + 1)'(count_now);
    for (int h = 0; h < MAX_HOSTS; h++) begin
      qos_host[h]             = '0;
      qos_host[h].lat_enable  = cfg_lat_enable[h];
      qos_host[h].credits_lat = 6'(cfg_credits_lat[h]);
      qos_host[h].credits_bw  = 6'(cfg_credits_bw[h]);
      qos_host[h].read_limit  = 9'(cfg_read_limit[h]);
      qos_host[h].token_rate  = 16'(h * 37);
      qos_host[h].token_depth = 16'(h * 11);
      hint[h]                 = HINT_W'(h * 5 + 1);
    end
  end

  // ---- Transaction records ----
  typedef struct {
    int           host;
    int           lane;
    epm_req_msg_t msg;
    bit           malformed;
    bit           pair;
    int           partner;
    bit           dropped;
    bit           abandoned;
    bit           decoded;
    bit           decided;
    bit           first;
    longint       sent_time;
    longint       dec_time;
    longint       dec_cycle;
    longint       accept_cycle;
    longint       line_time;
  } txn_t;

  txn_t         db                               [int];
  int           next_uid = 1;

  // ---- Host state ----
  int           held                             [HOSTS] [   2];
  int           advertised                       [HOSTS] [   2];
  int           granted_out                      [HOSTS];
  int           rsp_slots                        [HOSTS];
  longint       withhold_until                   [HOSTS];
  int           tag_q                            [HOSTS] [TAGS] [$];
  longint       quarantine                       [HOSTS] [TAGS];
  int           tag_lane                         [HOSTS] [TAGS];
  bit           ready_seen = 1'b0;
  bit           out_valid                        [LANES];
  epm_req_msg_t out_msg                          [LANES];
  int           out_uid                          [LANES];
  int           lat_q                            [LANES] [   $];
  bit           first_wanted = 1'b0;
  int           grant_pointer = 0;

  // ---- Test control ----
  bit           traffic_on = 1'b0;
  int           send_percent = 60;
  int           only_host = -1;
  bit           watch_order = 1'b0;
  int           watch_host = 0;
  int           order_lat_seen_bw                [LANES];
  bit           order_violation = 1'b0;
  bit           stall_host                       [HOSTS];
  int           idle_read_uid = 0;
  bit           rotation_on = 1'b0;
  int           rotation_host = 0;
  int           rotation_in                      [    $];
  int           rotation_out                     [    $];

  // ---- Results ----
  int           sent_count = 0;
  int           answered = 0;
  int           answered_read = 0;
  int           answered_write = 0;
  int           answered_malformed = 0;
  int           answered_access = 0;
  int           answered_poison = 0;
  int           case_opcode = 0;
  int           case_class = 0;
  int           case_host = 0;
  int           case_tag = 0;
  int           case_pair = 0;
  int           overflow_sent = 0;
  int           overrun_checks = 0;
  int           protocol_seen = 0;
  int           host_resets = 0;
  int           core_resets = 0;
  int           enable_toggles = 0;
  int           buffer_fills = 0;
  int           first_sent = 0;
  int           first_answered = 0;
  int           lat_checked = 0;
  int           lat_skipped = 0;
  longint       core_reset_time = -1_000_000_000;
  int           order_checks = 0;
  int           rotation_checks = 0;
  int           malformed_reports = 0;
  int           retire_count = 0;
  longint       req_latency_min = 64'h7fff_ffff;
  longint       req_latency_max = 0;
  longint       rsp_latency_min = 64'h7fff_ffff;
  longint       rsp_latency_max = 0;
  int           idle_samples = 0;

  // ---- Host model ----
  task automatic abandon_all();
    for (int h = 0; h < HOSTS; h++) begin
      for (int t = 0; t < TAGS; t++) begin
        if (tag_q[h][t].size() != 0) begin
          foreach (tag_q[h][t][i]) begin
            db[tag_q[h][t][i]].abandoned = 1'b1;
          end
          tag_q[h][t].delete();
          quarantine[h][t] = 64'h7fff_ffff_ffff;
        end
      end
      held[h]        = '{0, 0};
      granted_out[h] = 0;
    end
  endtask

  // Tag 127 of host 0 is kept for lines the core sends for no request
  function automatic bit tag_free(int h, int t);
    return (tag_q[h][t].size() == 0) && (quarantine[h][t] <= host_cycle) &&
        !((h == 0) && (t == TAGS - 1));
  endfunction

  function automatic int pick_tag(int h);
    int start = int'(host_rng.below(TAGS));
    for (int i = 0; i < TAGS; i++) begin
      int t = (start + i) % TAGS;
      if (tag_free(h, t)) begin
        return t;
      end
    end
    return -1;
  endfunction

  // Record a message and build it. The host samples it at the next edge.
  function automatic epm_req_msg_t build(int h, int lane, int t, logic [OPC_W-1:0] opcode,
                                         bit lat_class, int outcome, output int uid);
    epm_req_msg_t msg;
    txn_t         txn;

    uid = next_uid;
    next_uid++;
    msg.opcode = opcode;
    msg.host = SWITCHED ? epm_host_t'(h) : epm_host_t'(host_rng.below(16));
    msg.tag = epm_tag_t'(t);
    msg.cls = lat_class ? CLASS_LAT : CLASS_BW;
    msg.addr = {6'(host_rng.below(64)), 4'(outcome), 32'(uid)};
    for (int k = 0; k < 16; k++) begin
      msg.data[32*k+:32] = host_rng.next();
    end

    txn.host = h;
    txn.lane = lane;
    txn.msg = msg;
    txn.malformed = (opcode != OPC_READ) && (opcode != OPC_WRITE);
    txn.malformed |= lat_class && !cfg_lat_enable[tb_host_id(h)];
    txn.malformed |= SWITCHED && (h >= HOST_COUNT);
    txn.pair = 1'b0;
    txn.partner = 0;
    txn.dropped = 1'b0;
    txn.abandoned = 1'b0;
    txn.decoded = 1'b0;
    txn.decided = 1'b1;
    txn.first = 1'b0;
    txn.sent_time = $time + HOST_PERIOD;
    txn.dec_time = 0;
    txn.dec_cycle = 0;
    txn.accept_cycle = 0;
    txn.line_time = 0;
    db[uid] = txn;
    sent_count++;
    return msg;
  endfunction

  // Messages are driven only by the host model, which takes them from here
  task automatic queue_message(int lane, epm_req_msg_t msg, int uid);
    if (out_valid[lane]) begin
      $fatal(1, "tb: two messages queued for lane %0d in one cycle", lane);
    end
    out_valid[lane] = 1'b1;
    out_msg[lane]   = msg;
    out_uid[lane]   = uid;
  endtask

  // A normal message spends a credit and marks its tag busy
  task automatic send(int lane, int h, int t, logic [OPC_W-1:0] opcode, bit lat_class, int outcome,
                      output int uid);
    epm_req_msg_t msg;

    msg = build(h, lane, t, opcode, lat_class, outcome, uid);
    queue_message(lane, msg, uid);
    tag_q[h][t].push_back(uid);
    tag_lane[h][t] = lane;
    held[h][lat_class]--;
    if (held[h][lat_class] < 0) begin
      $fatal(1, "tb: host %0d sent class %0d without a credit", h, lat_class);
    end
  endtask

  function automatic logic [OPC_W-1:0] random_opcode();
    int unsigned r = host_rng.below(100);
    if (r < 55) begin
      return OPC_READ;
    end else if (r < 97) begin
      return OPC_WRITE;
    end
    case_opcode++;
    return host_rng.chance(50) ? 3'd0 : 3'd5;
  endfunction

  function automatic int random_outcome(logic [OPC_W-1:0] opcode);
    int unsigned r = host_rng.below(100);
    if (r < 6) begin
      return OUT_DEC_ACCESS;
    end else if (r < 12) begin
      return OUT_ADM_ACCESS;
    end else if ((r < 22) && (opcode == OPC_READ)) begin
      return OUT_POISON;
    end
    return OUT_OK;
  endfunction

  // Random traffic for one lane
  task automatic random_send(int lane);
    int h;
    int t;
    int cls;
    int uid;
    logic [OPC_W-1:0] opcode;

    h = (only_host >= 0) ? only_host : int'(host_rng.below(HOSTS));

    // Host beyond the configured count, sent rarely and only with a credit
    // from before the count was lowered
    if (SWITCHED && (h >= HOST_COUNT)) begin
      if ((held[h][0] == 0) || !host_rng.chance(5)) begin
        return;
      end
      t = pick_tag(h);
      if (t < 0) begin
        return;
      end
      send(lane, h, t, OPC_WRITE, 1'b0, OUT_OK, uid);
      case_host++;
      return;
    end

    cls = (held[h][1] > 0) && ((held[h][0] == 0) || host_rng.chance(40)) ? 1 : 0;
    if (held[h][cls] == 0) begin
      return;
    end

    // Duplicate of a tag that is surely still in flight: the host holds no
    // response credit at the port, so no response of it can have been taken.
    if ((granted_out[h] == 0) && host_rng.chance(3)) begin
      for (int k = 0; k < TAGS; k++) begin
        if ((tag_q[h][k].size() == 1) && (tag_lane[h][k] == lane) &&
            !db[tag_q[h][k][0]].malformed && (db[tag_q[h][k][0]].sent_time < $time)) begin
          send(lane, h, k, OPC_WRITE, cls[0], OUT_OK, uid);
          db[uid].malformed = 1'b1;
          case_tag++;
          return;
        end
      end
    end

    t = pick_tag(h);
    if (t < 0) begin
      return;
    end
    opcode = random_opcode();
    if (cls[0] && !cfg_lat_enable[tb_host_id(h)]) begin
      case_class++;
    end
    send(lane, h, t, opcode, cls[0], random_outcome(opcode), uid);
  endtask

  // First message after the port opens, in the cycle the first credit arrives
  task automatic first_send(int lane, int h, int cls);
    int t;
    int uid;

    // Every tag may have been abandoned at the reset; a quarantined one is
    // then reused, which is legal but gives up the stale check for that tag.
    t = pick_tag(h);
    for (int k = 0; (k < TAGS - 1) && (t < 0); k++) begin
      if (tag_q[h][k].size() == 0) begin
        t = k;
      end
    end
    if (t < 0) begin
      $fatal(1, "tb: no free tag for the first message");
    end
    send(lane, h, t, OPC_READ, cls[0], OUT_OK, uid);
    db[uid].first = 1'b1;
    first_sent++;
  endtask

  function automatic int pick_uid(int h, int t, bit want_malformed);
    foreach (tag_q[h][t][i]) begin
      if (db[tag_q[h][t][i]].malformed == want_malformed) begin
        return i;
      end
    end
    return -1;
  endfunction

  task automatic check_response(int lane, epm_rsp_msg_t rsp);
    int          h;
    int          index;
    int          uid;
    txn_t        txn;
    epm_status_e expect_status;
    bit          is_read_ok;

    h = tb_host_index(rsp.host);
    if (!SWITCHED && (rsp.host != epm_host_t'(LANE_BASE))) begin
      $fatal(1, "tb: response carries host %0d, not the port number", rsp.host);
    end
    if (granted_out[h] <= 0) begin
      $fatal(1, "tb: response to host %0d that holds no response credit", h);
    end
    granted_out[h]--;
    if (tag_q[h][rsp.tag].size() == 0) begin
      $fatal(1, "tb: response for host %0d tag %0d that is not outstanding (stale or duplicate)",
             h, rsp.tag);
    end
    index = pick_uid(h, int'(rsp.tag), rsp.status == STS_MALFORMED);
    if (index < 0) begin
      $fatal(1, "tb: host %0d tag %0d got status %0d that no outstanding message expects", h,
             rsp.tag, rsp.status);
    end
    uid = tag_q[h][rsp.tag][index];
    txn = db[uid];
    if (!txn.decided) begin
      $fatal(1, "tb: response before the message of uid %0d was decoded", uid);
    end
    if (SWITCHED && (txn.lane != lane)) begin
      $fatal(1, "tb: response of uid %0d on lane %0d, request came on lane %0d", uid, lane,
             txn.lane);
    end

    if (txn.malformed) begin
      expect_status = STS_MALFORMED;
    end else if ((outcome_of(
            txn.msg
        ) == OUT_DEC_ACCESS) || (outcome_of(
            txn.msg
        ) == OUT_ADM_ACCESS)) begin
      expect_status = STS_ACCESS;
    end else begin
      expect_status = STS_OK;
    end
    is_read_ok = (expect_status == STS_OK) && (txn.msg.opcode == OPC_READ);

    if (rsp.status != expect_status) begin
      $fatal(1, "tb: uid %0d status %0d, expected %0d", uid, rsp.status, expect_status);
    end
    if (rsp.opcode != txn.msg.opcode) begin
      $fatal(1, "tb: uid %0d opcode %0d, expected %0d", uid, rsp.opcode, txn.msg.opcode);
    end
    if (rsp.hint != hint[tb_host_id(h)]) begin
      $fatal(1, "tb: uid %0d hint %0d, expected %0d", uid, rsp.hint, hint[tb_host_id(h)]);
    end
    if (rsp.poison != (is_read_ok && (outcome_of(txn.msg) == OUT_POISON))) begin
      $fatal(1, "tb: uid %0d poison %0d wrong", uid, rsp.poison);
    end
    if (rsp.data != (is_read_ok ? line_data(uid) : '0)) begin
      $fatal(1, "tb: uid %0d data wrong", uid);
    end

    // Latency sample of a read line, bounded by when the line came in and when
    // the host saw the response
    if (is_read_ok) begin
      int     cycles;
      longint low;
      longint high;

      // A core reset can clear the sample of a response that was already
      // crossing, and the host may still take that response before it sees
      // o_port_ready fall.
      if (lat_q[lane].size() == 0) begin
        if ($time - core_reset_time >= 20 * HOST_PERIOD) begin
          $fatal(1, "tb: read response of uid %0d without a latency sample", uid);
        end
        lat_skipped++;
      end else begin
        cycles = lat_q[lane].pop_front();
        low = txn.accept_cycle - txn.dec_cycle;
        high = longint'($time) / CORE_PERIOD - txn.dec_cycle + 1;
        if ((longint'(cycles) < low) || (longint'(cycles) > high)) begin
          $fatal(1, "tb: uid %0d latency sample %0d outside %0d..%0d", uid, cycles, low, high);
        end
        lat_checked++;
      end
      if (uid == idle_read_uid) begin
        longint rsp_ps = $time - HOST_PERIOD - txn.line_time;
        longint req_ps = txn.dec_time - txn.sent_time;
        req_latency_min = (req_ps < req_latency_min) ? req_ps : req_latency_min;
        req_latency_max = (req_ps > req_latency_max) ? req_ps : req_latency_max;
        rsp_latency_min = (rsp_ps < rsp_latency_min) ? rsp_ps : rsp_latency_min;
        rsp_latency_max = (rsp_ps > rsp_latency_max) ? rsp_ps : rsp_latency_max;
        idle_samples++;
      end
    end

    if (rotation_on && (h == rotation_host) && is_read_ok && (txn.msg.cls == CLASS_LAT)) begin
      rotation_out.push_back(uid);
    end

    if (watch_order && (h == watch_host)) begin
      if (txn.msg.cls == CLASS_BW) begin
        order_lat_seen_bw[lane]++;
      end else if (order_lat_seen_bw[lane] != 0) begin
        order_violation = 1'b1;
      end
      order_checks++;
    end

    answered++;
    answered_read += (rsp.opcode == OPC_READ);
    answered_write += (rsp.opcode == OPC_WRITE);
    answered_malformed += (rsp.status == STS_MALFORMED);
    answered_access += (rsp.status == STS_ACCESS);
    answered_poison += rsp.poison;
    first_answered += txn.first;
    tag_q[h][rsp.tag].delete(index);
    db.delete(uid);
  endtask

  always @(posedge host_clk) begin
    bit ready_now;

    host_cycle++;
    ready_now = port_ready;
    if (ready_seen && !ready_now) begin
      abandon_all();
    end
    if (!ready_seen && ready_now) begin
      first_wanted = 1'b1;
      for (int h = 0; h < HOSTS; h++) begin
        advertised[h][1] = (SWITCHED && (h >= count_now)) ? 0 : cfg_credits_lat[tb_host_id(h)];
        advertised[h][0] = (SWITCHED && (h >= count_now)) ? 0 : cfg_credits_bw[tb_host_id(h)];
      end
      for (int h = 0; h < HOSTS; h++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (quarantine[h][t] == 64'h7fff_ffff_ffff) begin
            quarantine[h][t] = host_cycle + QUARANTINE;
          end
        end
      end
    end
    ready_seen = ready_now;

    // Credits
    for (int l = 0; l < LANES; l++) begin
      if (req_credit_valid[l]) begin
        automatic int h = tb_host_index(req_credit[l].host);
        automatic int c = (req_credit[l].cls == CLASS_LAT) ? 1 : 0;

        if (!ready_now) begin
          $fatal(1, "tb: credit while the port is not ready");
        end
        held[h][c]++;
        if (held[h][c] > advertised[h][c]) begin
          $fatal(1, "tb: host %0d holds %0d class %0d credits, more than the %0d configured", h,
                 held[h][c], c, advertised[h][c]);
        end
      end
    end

    // Responses
    for (int l = 0; l < LANES; l++) begin
      if (rsp_valid[l]) begin
        if (!ready_now) begin
          $fatal(1, "tb: response while the port is not ready");
        end
        check_response(l, rsp_msg[l]);
      end
    end

    // Messages for the next cycle
    if (ready_now && host_rst_n) begin
      if (first_wanted && !out_valid[0]) begin
        for (int h = 0; h < HOSTS; h++) begin
          for (int c = 1; c >= 0; c--) begin
            if (first_wanted && (held[h][c] > 0)) begin
              first_send(0, h, c);
              first_wanted = 1'b0;
            end
          end
        end
      end
      if (traffic_on) begin
        for (int l = 0; l < LANES; l++) begin
          if (!out_valid[l] && host_rng.chance(send_percent)) begin
            random_send(l);
          end
        end
      end
    end
    for (int l = 0; l < LANES; l++) begin
      req_valid[l] <= out_valid[l];
      req_msg[l]   <= out_msg[l];
      if (out_valid[l]) begin
        db[out_uid[l]].sent_time = $time + HOST_PERIOD;
      end
      out_valid[l] = 1'b0;
    end

    // Response credits for the next cycle
    for (int l = 0; l < LANES; l++) begin
      rsp_credit_valid[l] <= 1'b0;
      rsp_credit_host[l]  <= '0;
    end
    if (ready_now && host_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        for (int attempt = 0; attempt < HOSTS; attempt++) begin
          automatic int h = grant_pointer;

          grant_pointer = (grant_pointer + 1) % HOSTS;
          if ((granted_out[h] < rsp_slots[h]) && (withhold_until[h] <= host_cycle) && host_rng.chance(
                  80
              )) begin
            granted_out[h]++;
            rsp_credit_valid[l] <= 1'b1;
            rsp_credit_host[l]  <= SWITCHED ? epm_host_t'(h) : epm_host_t'(host_rng.below(16));
            break;
          end
        end
      end
    end
  end

  // ---- Core model ----
  typedef struct {
    int uid;
    int lane;
    int host;
    bit lat;
    bit is_write;
    int outcome;
  } pool_t;

  typedef struct {
    int               uid;
    int               lane;
    int               host;
    int               kind;
    logic             gen;
    longint           due;
    logic [OPC_W-1:0] opcode;
    epm_tag_t         tag;
    bit               lat;
    bit               poison;
  } work_t;

  pool_t pool_q            [    $];
  work_t work_q            [    $];
  work_t adm_q             [    $];
  work_t line_q            [LANES] [$];
  int    outstanding       [HOSTS];
  int    stage1_uid        [LANES];
  bit    stage1_valid      [LANES];
  int    line_min = 10;
  int    line_max = 160;
  bit    flush_seen = 1'b1;
  logic  gen_seen = 1'b0;
  bit    line_hold         [LANES];
  bit    line_burst        [LANES];
  int    bogus_lines = 0;
  int    pool_grants       [HOSTS] [2];
  int    bogus_sent = 0;
  int    flushes_seen = 0;
  int    pair_status       [int];

  task automatic core_clear();
    pool_q.delete();
    work_q.delete();
    adm_q.delete();
    for (int l = 0; l < LANES; l++) begin
      line_q[l].delete();
      stage1_valid[l] = 1'b0;
    end
    for (int h = 0; h < HOSTS; h++) begin
      outstanding[h] = 0;
    end
  endtask

  function automatic epm_short_rsp_t noise_rsp();
    epm_short_rsp_t rsp;
    rsp.valid = 1'b1;
    rsp.lane = SWITCHED ? epm_lane_t'(2 + core_rng.below(2)) :
        epm_lane_t'((LANE_BASE + 1 + core_rng.below(3)) % 4);
    rsp.opcode = OPC_WRITE;
    rsp.host = epm_host_t'(core_rng.below(16));
    rsp.tag = epm_tag_t'(core_rng.below(TAGS));
    rsp.status = STS_OK;
    return rsp;
  endfunction

  // Decoder stage 2 for the message decoded in the previous cycle
  task automatic decode_finish(int l);
    int    uid = stage1_uid[l];
    txn_t  txn = db[uid];
    bit    bad = (chk_status[l] == STS_MALFORMED);
    pool_t entry;

    if (bad != malformed[l].valid) begin
      $fatal(1, "tb: malformed report %0d does not match check status %0d", malformed[l].valid,
             bad);
    end
    if (bad) begin
      malformed_reports++;
      if ((malformed[l].kind != ERR_MALFORMED) || (malformed[l].host != tb_host_id(
              txn.host
          )) || (malformed[l].haddr != txn.msg.addr)) begin
        $fatal(1, "tb: malformed report fields wrong for uid %0d", uid);
      end
    end

    if (!txn.abandoned) begin
      if (txn.pair) begin
        // One of a same-cycle pair is malformed, and either may be the one
        db[uid].malformed = bad;
        db[uid].decided   = 1'b1;
        if (pair_status.exists(txn.partner)) begin
          if (pair_status[txn.partner] == int'(bad)) begin
            $fatal(1, "tb: pair %0d and %0d: %0d malformed, expected exactly one", uid,
                   txn.partner, bad ? 2 : 0);
          end
          case_pair++;
        end else begin
          pair_status[uid] = int'(bad);
        end
      end else if (bad != txn.malformed) begin
        $fatal(1, "tb: uid %0d check status %0d, expected malformed %0d", uid, chk_status[l],
               txn.malformed);
      end
    end

    dec_err[l] <= '0;
    if (bad || (outcome_of(txn.msg) == OUT_DEC_ACCESS)) begin
      dec_err[l].valid  <= 1'b1;
      dec_err[l].lane   <= epm_lane_t'(LANE_BASE + l);
      dec_err[l].opcode <= txn.msg.opcode;
      dec_err[l].host   <= tb_host_id(txn.host);
      dec_err[l].tag    <= txn.msg.tag;
      dec_err[l].status <= bad ? STS_MALFORMED : STS_ACCESS;
    end else if (!port_flush) begin
      entry.uid      = uid;
      entry.lane     = l;
      entry.host     = txn.host;
      entry.lat      = (txn.msg.cls == CLASS_LAT);
      entry.is_write = (txn.msg.opcode == OPC_WRITE);
      entry.outcome  = outcome_of(txn.msg);
      pool_q.push_back(entry);
    end
  endtask

  always @(posedge core_clk) begin
    core_cycle++;
    if (core_cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb: watchdog expired");
    end

    if (!core_rst_n) begin
      core_clear();
      flush_seen = 1'b1;
      gen_seen   = port_gen;
      dec_err    <= '0;
      adm_rsp    <= '0;
      credit_evt <= '0;
      line_valid <= '0;
      old_busy   <= 1'b0;
    end else begin
      int granted;

      // Events from the port
      for (int l = 0; l < LANES; l++) begin
        if (retire[l].valid) begin
          automatic int h = tb_host_index(retire[l].host);
          outstanding[h]--;
          retire_count++;
          if (outstanding[h] < 0) begin
            $fatal(1, "tb: retire for host %0d without an outstanding read", h);
          end
        end
        if (lat_sample[l].valid) begin
          lat_q[l].push_back(int'(lat_sample[l].cycles));
        end
      end
      protocol_seen += protocol_err;
      // The generation toggles as a flush starts, and the flush ends only
      // once no work of the old generation is left in the core
      if (port_flush && !flush_seen && (port_gen == gen_seen)) begin
        $fatal(1, "tb: o_port_gen did not toggle at the start of a flush");
      end
      if (flush_seen && !port_flush) begin
        foreach (work_q[i]) begin
          if (work_q[i].gen != port_gen) begin
            $fatal(1, "tb: flush ended with old-generation work still in the core");
          end
        end
        for (int l = 0; l < LANES; l++) begin
          lat_q[l].delete();
        end
        flushes_seen++;
      end
      flush_seen = port_flush;
      gen_seen   = port_gen;

      // Decoder
      for (int l = 0; l < LANES; l++) begin
        dec_err[l] <= '0;
        if (stage1_valid[l]) begin
          decode_finish(l);
        end
        stage1_valid[l] = 1'b0;
        if (dec_valid[l]) begin
          automatic int uid = uid_of(dec_msg[l]);
          epm_req_msg_t expect_msg;

          if (!db.exists(uid)) begin
            $fatal(1, "tb: decoder got unknown uid %0d", uid);
          end
          if (db[uid].dropped) begin
            $fatal(1, "tb: message sent without a credit reached the decoder");
          end
          if (db[uid].decoded) begin
            $fatal(1, "tb: uid %0d decoded twice", uid);
          end
          expect_msg = db[uid].msg;
          expect_msg.host = tb_host_id(db[uid].host);
          if (dec_msg[l] != expect_msg) begin
            $fatal(1, "tb: decoder message of uid %0d differs from the one sent", uid);
          end
          db[uid].decoded = 1'b1;
          db[uid].dec_time = $time - CORE_PERIOD;
          db[uid].dec_cycle = core_cycle;
          stage1_uid[l] = uid;
          stage1_valid[l] = 1'b1;
        end
      end

      // Pool, dropped while the port flushes
      if (port_flush) begin
        pool_q.delete();
      end
      credit_evt <= '0;
      granted = 0;
      for (int attempt = 0; (attempt < 4) && (granted < 2) && (pool_q.size() != 0); attempt++) begin
        automatic int    index = int'(core_rng.below(pool_q.size()));
        automatic pool_t entry = pool_q[index];
        if (!stall_host[entry.host] && core_rng.chance(
                60
            ) && (entry.is_write || (entry.outcome == OUT_ADM_ACCESS) ||
                  (outstanding[entry.host] < cfg_read_limit[tb_host_id(
                entry.host
            )]))) begin
          work_t work;
          automatic txn_t txn = db[entry.uid];

          credit_evt[granted].valid <= 1'b1;
          credit_evt[granted].lane  <= epm_lane_t'(LANE_BASE + entry.lane);
          credit_evt[granted].host  <= tb_host_id(entry.host);
          credit_evt[granted].cls   <= entry.lat ? CLASS_LAT : CLASS_BW;
          granted++;
          pool_grants[entry.host][entry.lat]++;

          work.uid    = entry.uid;
          work.lane   = entry.lane;
          work.host   = entry.host;
          work.gen    = port_gen;
          work.opcode = txn.msg.opcode;
          work.tag    = txn.msg.tag;
          work.lat    = entry.lat;
          work.poison = (entry.outcome == OUT_POISON);
          if (entry.outcome == OUT_ADM_ACCESS) begin
            work.kind = KIND_ADM_ACCESS;
            work.due  = core_cycle + 1 + core_rng.below(3);
          end else if (entry.is_write) begin
            work.kind = KIND_WRITE_OK;
            work.due  = core_cycle + 1 + core_rng.below(3);
          end else begin
            work.kind = KIND_LINE;
            work.due  = core_cycle + line_min + core_rng.below(line_max - line_min + 1);
            outstanding[entry.host]++;
          end
          work_q.push_back(work);
          pool_q.delete(index);
        end
      end
      for (int k = granted; k < 2; k++) begin
        if (core_rng.chance(15)) begin
          credit_evt[k].valid <= 1'b1;
          credit_evt[k].lane  <= noise_rsp().lane;
          credit_evt[k].host  <= epm_host_t'(core_rng.below(16));
          credit_evt[k].cls   <= core_rng.chance(50) ? CLASS_LAT : CLASS_BW;
        end
      end

      // Admitted work finishing, old generations dropped
      for (int i = work_q.size() - 1; i >= 0; i--) begin
        if (work_q[i].due <= core_cycle) begin
          if (work_q[i].gen != port_gen) begin
            if (work_q[i].kind == KIND_LINE) begin
              outstanding[work_q[i].host]--;
            end
          end else if (work_q[i].kind == KIND_LINE) begin
            line_q[work_q[i].lane].push_back(work_q[i]);
          end else begin
            adm_q.push_back(work_q[i]);
          end
          work_q.delete(i);
        end
      end

      // Lines for a tag that is not in flight, which the port must drop
      if ((bogus_lines != 0) && !port_flush && core_rng.chance(5)) begin
        automatic work_t work;
        work.uid = -1;
        work.lane = int'(core_rng.below(LANES));
        work.host = 0;
        work.kind = KIND_LINE;
        work.gen = port_gen;
        work.due = core_cycle;
        work.opcode = OPC_READ;
        work.tag = epm_tag_t'(TAGS - 1);
        work.lat = core_rng.chance(50);
        work.poison = 1'b0;
        line_q[work.lane].push_back(work);
        outstanding[0]++;
        bogus_lines--;
        bogus_sent++;
      end

      // Admission responses, both ports shared by every lane
      adm_rsp <= '0;
      for (int k = 0; k < 2; k++) begin
        while ((adm_q.size() != 0) && (adm_q[0].gen != port_gen)) begin
          void'(adm_q.pop_front());
        end
        if ((adm_q.size() != 0) && core_rng.chance(80)) begin
          automatic work_t work = adm_q.pop_front();
          adm_rsp[k].valid  <= 1'b1;
          adm_rsp[k].lane   <= epm_lane_t'(LANE_BASE + work.lane);
          adm_rsp[k].opcode <= work.opcode;
          adm_rsp[k].host   <= tb_host_id(work.host);
          adm_rsp[k].tag    <= work.tag;
          adm_rsp[k].status <= (work.kind == KIND_ADM_ACCESS) ? STS_ACCESS : STS_OK;
        end else if (core_rng.chance(15)) begin
          adm_rsp[k] <= noise_rsp();
        end
      end

      // Lines, held until taken
      for (int l = 0; l < LANES; l++) begin
        if (line_valid[l] && line_ready[l]) begin
          automatic work_t work = line_q[l].pop_front();
          if (work.uid > 0) begin
            db[work.uid].accept_cycle = core_cycle;
            db[work.uid].line_time = $time - CORE_PERIOD;
          end
          if (rotation_on && (work.uid > 0) && (work.host == rotation_host) && work.lat) begin
            rotation_in.push_back(work.uid);
          end
        end
        while ((line_q[l].size() != 0) && (line_q[l][0].gen != port_gen)) begin
          automatic work_t work = line_q[l].pop_front();
          outstanding[work.host]--;
        end
        if ((line_q[l].size() != 0) && ((line_valid[l] && !line_ready[l]) ||
                                        (!line_hold[l] && (line_burst[l] || core_rng.chance(
                85
            ))))) begin
          line_valid[l]  <= 1'b1;
          line[l].host   <= tb_host_id(line_q[l][0].host);
          line[l].tag    <= line_q[l][0].tag;
          line[l].cls    <= line_q[l][0].lat ? CLASS_LAT : CLASS_BW;
          line[l].poison <= line_q[l][0].poison;
          line[l].data   <= line_data(line_q[l][0].uid);
        end else begin
          line_valid[l] <= 1'b0;
        end
      end

      // Old generation still in the core
      begin
        automatic bit busy = 1'b0;
        foreach (work_q[i]) busy |= (work_q[i].gen != port_gen);
        foreach (adm_q[i]) busy |= (adm_q[i].gen != port_gen);
        for (int l = 0; l < LANES; l++) begin
          foreach (line_q[l][i]) busy |= (line_q[l][i].gen != port_gen);
        end
        old_busy <= busy;
      end
    end
  end

  // ---- Test sequence ----
  task automatic host_wait(int cycles);
    repeat (cycles) @(posedge host_clk);
  endtask

  task automatic wait_ready();
    int guard = 0;
    while (!port_ready || (host_cycle < 0)) begin
      @(posedge host_clk);
      guard++;
      if (guard > 20000) begin
        $fatal(1, "tb: port never became ready");
      end
    end
  endtask

  function automatic bit host_idle(int h);
    for (int t = 0; t < TAGS; t++) begin
      if (tag_q[h][t].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit hosts_idle(int first_host, int last_host);
    for (int h = first_host; h <= last_host; h++) begin
      if (!host_idle(h)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit all_idle();
    for (int h = 0; h < HOSTS; h++) begin
      if (!host_idle(h)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(int limit);
    int guard = 0;
    traffic_on = 1'b0;
    for (int h = 0; h < HOSTS; h++) begin
      withhold_until[h] = 0;
    end
    while (!all_idle()) begin
      @(posedge host_clk);
      guard++;
      if (guard > limit) begin
        $fatal(1, "tb: outstanding messages never answered");
      end
    end
  endtask

  task automatic host_reset();
    @(posedge host_clk);
    host_rst_n <= 1'b0;
    host_wait(2 + int'(ctrl_rng.below(10)));
    host_rst_n <= 1'b1;
    host_resets++;
  endtask

  task automatic core_reset();
    @(posedge core_clk);
    core_rst_n <= 1'b0;
    enable     <= 1'b0;
    core_reset_time = $time;
    repeat (2 + int'(ctrl_rng.below(10))) @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (40) @(posedge core_clk);
    enable <= 1'b1;
    core_resets++;
  endtask

  // Enable cleared and set again without a reset, which flushes the port
  task automatic enable_toggle();
    @(posedge core_clk);
    enable <= 1'b0;
    repeat (5 + int'(ctrl_rng.below(100))) @(posedge core_clk);
    enable <= 1'b1;
    enable_toggles++;
  endtask

  // Send one host's messages one at a time and wait for each answer
  task automatic directed_send(int lane, int h, int t, logic [OPC_W-1:0] opcode, bit lat_class,
                               int outcome, output int uid);
    int guard = 0;

    while ((held[h][lat_class] == 0) || out_valid[lane]) begin
      @(posedge host_clk);
      guard++;
      if (guard > 20000) begin
        $fatal(
            1,
            "tb: host %0d waits for a class %0d credit (pool %0d, outstanding reads %0d, ready %0d)",
            h, lat_class, pool_q.size(), outstanding[h], port_ready);
      end
    end
    send(lane, h, t, opcode, lat_class, outcome, uid);
    @(posedge host_clk);
  endtask

  // Latency class first: queue a mix for a host that holds no response
  // credit, then let the credits go and watch the order on each lane.
  task automatic check_latency_first(int h);
    int uid;
    int count = 0;

    empty_credits(h, int'(host_rng.below(LANES)));
    for (int i = 0; i < 24; i++) begin
      int t = pick_tag(h);
      bit lat_class = (i % 3 == 0) && (cfg_credits_lat[tb_host_id(h)] != 0);
      logic [OPC_W-1:0] opcode = host_rng.chance(50) ? OPC_READ : OPC_WRITE;
      if (t >= 0) begin
        // A decoder error keeps its credit until it is answered, so only one
        // is sent while the host takes no responses
        directed_send(int'(host_rng.below(LANES)), h, t, opcode, lat_class,
                      (i == 4) ? OUT_DEC_ACCESS : (i % 5 == 4) ? OUT_ADM_ACCESS : OUT_OK, uid);
        count++;
      end
    end
    host_wait(400);
    for (int l = 0; l < LANES; l++) begin
      order_lat_seen_bw[l] = 0;
    end
    order_violation = 1'b0;
    watch_host = h;
    watch_order = 1'b1;
    withhold_until[h] = 0;
    drain(20000);
    watch_order = 1'b0;
    if (order_violation) begin
      $fatal(1, "tb: a bandwidth-class response went ahead of a latency-class one");
    end
    if (count < 10) begin
      $fatal(1, "tb: latency order check sent only %0d messages", count);
    end
  endtask

  // Latency-class lines that wait together leave in the rotation order of
  // their buffer slots, which is their arrival order into an empty buffer.
  // Latency-class write completions of the same host are taken in between,
  // and the line pick must keep its place while they go.
  task automatic check_line_rotation(int h);
    int uid;
    int start;
    int reads = 0;

    while (bogus_lines != 0) begin
      host_wait(10);
    end
    drain(40000);
    host_wait(50);
    empty_credits(h, 0);
    rotation_in.delete();
    rotation_out.delete();
    rotation_host = h;
    rotation_on   = 1'b1;
    for (int i = 0; i < 12; i++) begin
      int t = pick_tag(h);
      if (t < 0) begin
        $fatal(1, "tb: host %0d has no free tag for the rotation check", h);
      end
      directed_send(0, h, t, (i % 2 == 0) ? OPC_READ : OPC_WRITE, 1'b1, OUT_OK, uid);
      reads += (i % 2 == 0);
    end
    host_wait(400);
    withhold_until[h] = 0;
    drain(20000);
    rotation_on = 1'b0;

    if ((rotation_in.size() != reads) || (rotation_out.size() != reads)) begin
      $fatal(1, "tb: rotation check saw %0d lines in and %0d out, expected %0d",
             rotation_in.size(), rotation_out.size(), reads);
    end
    start = -1;
    foreach (rotation_in[i]) begin
      if (rotation_in[i] == rotation_out[0]) begin
        start = i;
      end
    end
    for (int i = 0; i < reads; i++) begin
      if ((start < 0) || (rotation_out[i] != rotation_in[(start+i)%reads])) begin
        $fatal(1, "tb: latency-class line %0d of host %0d left out of rotation order", i, h);
      end
    end
    rotation_checks++;
  endtask

  // Every malformed case, directed
  task automatic check_malformed(int h);
    int uid;
    int t;

    t = pick_tag(h);
    directed_send(0, h, t, 3'd0, 1'b0, OUT_OK, uid);
    t = pick_tag(h);
    directed_send(0, h, t, 3'd7, 1'b0, OUT_OK, uid);
    case_opcode += 2;
    drain(5000);

    if (SWITCHED) begin
      t = pick_tag(10);
      directed_send(0, 10, t, OPC_READ, 1'b1, OUT_OK, uid);
      case_class++;
      t = pick_tag(HOST_COUNT);
      directed_send(0, HOST_COUNT, t, OPC_READ, 1'b0, OUT_OK, uid);
      case_host++;
    end else begin
      cfg_lat_enable[LANE_BASE] = 1'b0;
      host_wait(4);
      t = pick_tag(h);
      directed_send(0, h, t, OPC_WRITE, 1'b1, OUT_OK, uid);
      case_class++;
      host_wait(20);
      cfg_lat_enable[LANE_BASE] = 1'b1;
    end
    drain(5000);

    // Tag in flight, held by withholding the response credits
    withhold_until[h] = 64'h7fff_ffff_ffff;
    while (granted_out[h] != 0) begin
      t = pick_tag(h);
      directed_send(0, h, t, OPC_WRITE, 1'b0, OUT_OK, uid);
      host_wait(40);
    end
    t = pick_tag(h);
    directed_send(0, h, t, OPC_READ, 1'b0, OUT_OK, uid);
    host_wait(10);
    directed_send(0, h, t, OPC_WRITE, 1'b0, OUT_OK, uid);
    db[uid].malformed = 1'b1;
    case_tag++;
    host_wait(200);
    drain(5000);

    // Same host and tag on both lanes in one cycle
    if (SWITCHED) begin
      int uid_a;
      int uid_b;
      epm_req_msg_t msg_a;
      epm_req_msg_t msg_b;

      while (held[h][0] < 2) begin
        @(posedge host_clk);
      end
      t = pick_tag(h);
      msg_a = build(h, 0, t, OPC_WRITE, 1'b0, OUT_OK, uid_a);
      msg_b = build(h, 1, t, OPC_WRITE, 1'b0, OUT_OK, uid_b);
      db[uid_a].pair = 1'b1;
      db[uid_b].pair = 1'b1;
      db[uid_a].partner = uid_b;
      db[uid_b].partner = uid_a;
      db[uid_a].decided = 1'b0;
      db[uid_b].decided = 1'b0;
      while (out_valid[0] || out_valid[LANES-1]) begin
        @(posedge host_clk);
      end
      queue_message(0, msg_a, uid_a);
      queue_message(LANES - 1, msg_b, uid_b);
      tag_q[h][t].push_back(uid_a);
      tag_q[h][t].push_back(uid_b);
      held[h][0] -= 2;
      @(posedge host_clk);
      drain(5000);
    end
  endtask

  // A message beyond the credits: hold the host's pool entries, use every
  // credit, then send one more.
  task automatic check_overflow(int h);
    int           uid;
    int           errors_before;
    epm_req_msg_t msg;
    int           t;

    stall_host[h] = 1'b1;
    while (held[h][0] != 0) begin
      t = pick_tag(h);
      directed_send(0, h, t, OPC_WRITE, 1'b0, OUT_OK, uid);
    end
    host_wait(300);
    if (held[h][0] != 0) begin
      $fatal(1, "tb: credit came back while the pool was held");
    end
    errors_before = protocol_seen;
    t = pick_tag(h);
    msg = build(h, 0, t, OPC_WRITE, 1'b0, OUT_OK, uid);
    db[uid].dropped = 1'b1;
    while (out_valid[0]) begin
      @(posedge host_clk);
    end
    queue_message(0, msg, uid);
    overflow_sent++;
    @(posedge host_clk);
    host_wait(100);
    if (protocol_seen != errors_before + 1) begin
      $fatal(1, "tb: message beyond the credits raised %0d protocol errors",
             protocol_seen - errors_before);
    end
    stall_host[h] = 1'b0;
    drain(10000);
    db.delete(uid);
  endtask

  // A message beyond the credits once earlier messages have left the pool.
  // Every credit is spent in a burst, and the next message goes out after the
  // first of them is admitted and before any credit is back at the host, so
  // the pool has room for it but the host holds no credit. The message must
  // be dropped with a protocol error, mark no tag and bring no credit back.
  // A burst longer than the credit return time is held in the pool until it
  // has been sent whole.
  task automatic check_overrun(int h, int cls, bit hold_pool);
    int           uid;
    int           t;
    int           count;
    int           grants_before;
    int           errors_before;
    int           guard;
    int           gap;
    int           drop_lane;
    epm_req_msg_t msg;

    guard = 0;
    while ((held[h][cls] != advertised[h][cls]) || !host_idle(
        h
    )) begin
      @(posedge host_clk);
      guard++;
      if (guard > 20000) begin
        $fatal(1, "tb: host %0d class %0d credits never came home before the overrun check", h,
               cls);
      end
    end
    count = held[h][cls];
    if (count == 0) begin
      $fatal(1, "tb: host %0d has no class %0d credit for the overrun check", h, cls);
    end
    grants_before = pool_grants[h][cls];
    errors_before = protocol_seen;

    // Burst on consecutive host cycles, queued just after the host model's edge
    stall_host[h] = hold_pool;
    for (int i = 0; i < count; i++) begin
      @(posedge host_clk);
      #1;
      t = pick_tag(h);
      send(0, h, t, OPC_READ, cls[0], OUT_OK, uid);
    end
    if (hold_pool) begin
      host_wait(50);
      if (pool_grants[h][cls] != grants_before) begin
        $fatal(1, "tb: a message of host %0d left the pool while it was held", h);
      end
      stall_host[h] = 1'b0;
    end

    // Overrun once a message of the burst has been admitted
    gap = 0;
    do begin
      @(posedge host_clk);
      #1;
      gap++;
      if (held[h][cls] != 0) begin
        $fatal(1, "tb: a credit of host %0d came back before the overrun was sent", h);
      end
      if (gap > 200) begin
        $fatal(1, "tb: no message of the burst left the pool");
      end
    end while (pool_grants[h][cls] == grants_before);
    drop_lane = LANES - 1;
    t = pick_tag(h);
    msg = build(h, drop_lane, t, OPC_READ, cls[0], OUT_OK, uid);
    db[uid].dropped = 1'b1;
    queue_message(drop_lane, msg, uid);
    overflow_sent++;

    // A credit shown in the overrun's own cycle is not yet held, so none may
    // have arrived by the edge that sends it
    @(posedge host_clk);
    #1;
    if (held[h][cls] != 0) begin
      $fatal(1, "tb: a credit of host %0d arrived with the overrun, which is then legal", h);
    end
    host_wait(100);
    if (protocol_seen != errors_before + 1) begin
      $fatal(1, "tb: overrun after admission raised %0d protocol errors",
             protocol_seen - errors_before);
    end
    drain(10000);
    db.delete(uid);
    host_wait(50);
    if (held[h][cls] != advertised[h][cls]) begin
      $fatal(1, "tb: host %0d class %0d holds %0d credits after the overrun, expected %0d", h, cls,
             held[h][cls], advertised[h][cls]);
    end

    // The dropped message's tag was never marked, so a read on it is answered
    directed_send(0, h, t, OPC_READ, cls[0], OUT_OK, uid);
    drain(10000);
    overrun_checks++;
    $display("tb: class %0d overrun of host %0d sent %0d host cycles after a burst of %0d", cls, h,
             gap, count);
  endtask

  // A host that takes no responses must not hold up another host
  task automatic check_isolation(int blocked, int other);
    int start;

    withhold_until[blocked] = 64'h7fff_ffff_ffff;
    only_host = blocked;
    traffic_on = 1'b1;
    send_percent = 90;
    host_wait(3000);
    only_host = other;
    start = answered;
    host_wait(3000);
    traffic_on = 1'b0;
    if (answered - start < 100) begin
      $fatal(1, "tb: host %0d got %0d responses while host %0d was blocked", other,
             answered - start, blocked);
    end
    if (host_idle(blocked)) begin
      $fatal(1, "tb: blocked host %0d had nothing outstanding", blocked);
    end
    only_host = -1;
    send_percent = 60;
    drain(20000);
  endtask

  // Use up the response credits a host granted earlier, so that its
  // responses stay in the port
  task automatic empty_credits(int h, int lane);
    int uid;
    int t;

    withhold_until[h] = 64'h7fff_ffff_ffff;
    while (granted_out[h] != 0) begin
      t = pick_tag(h);
      directed_send(lane, h, t, OPC_WRITE, 1'b0, OUT_OK, uid);
      host_wait(20);
    end
  endtask

  // Send reads from a group of hosts on one lane, as fast as credits allow
  task automatic send_reads(int lane, int first_host, int last_host, int count);
    int reads_sent  [HOSTS];
    int guard = 0;
    int uid;
    int t;
    bit more = 1'b1;

    for (int h = 0; h < HOSTS; h++) begin
      reads_sent[h] = 0;
    end
    while (more) begin
      @(posedge host_clk);
      more = 1'b0;
      for (int h = first_host; h <= last_host; h++) begin
        if (reads_sent[h] < count) begin
          more = 1'b1;
          if (!out_valid[lane] && (held[h][0] > 0)) begin
            t = pick_tag(h);
            if (t >= 0) begin
              send(lane, h, t, OPC_READ, 1'b0, OUT_OK, uid);
              reads_sent[h]++;
            end
          end
        end
      end
      guard++;
      if (guard > 40000) begin
        $fatal(1, "tb: reads of hosts %0d..%0d never all sent", first_host, last_host);
      end
    end
  endtask

  // Full response buffer and a full response crossing. Lines are held back
  // and then arrive in every cycle for hosts that banked many response
  // credits, so the pick outruns the host side and the crossing fills. In the
  // switched build bank 0 is first filled by hosts that take no responses, so
  // the later lines of lane 0 borrow bank 1 and both lanes read it.
  task automatic check_buffer_full();
    if (SWITCHED) begin
      for (int h = 0; h < 8; h++) begin
        empty_credits(h, 0);
      end
      send_reads(0, 0, 7, 16);
      host_wait(1500);
      // Both lanes get their lines in every cycle, lane 0 borrowing bank 1
      // while lane 1 writes and reads it
      for (int h = 8; h < HOST_COUNT; h++) begin
        rsp_slots[h] = 64;
      end
      host_wait(400);
      line_hold = '{default: 1'b1};
      fork
        send_reads(0, 8, 9, 48);
        send_reads(1, 10, HOST_COUNT - 1, 8);
      join
      host_wait(800);
      line_burst = '{default: 1'b1};
      line_hold  = '{default: 1'b0};
      while (!hosts_idle(
          8, HOST_COUNT - 1
      )) begin
        @(posedge host_clk);
      end
      line_burst = '{default: 1'b0};

      // Lane 0 stalls on a full crossing with lines of bank 1, while lane 1
      // lines wait in bank 1 for credits that then come in every host cycle,
      // so lane 1 reads bank 1 under the stalled lane 0
      for (int h = 10; h < HOST_COUNT; h++) begin
        empty_credits(h, 1);
      end
      host_wait(400);
      line_hold[0] = 1'b1;
      fork
        send_reads(0, 8, 9, 48);
        send_reads(1, 10, HOST_COUNT - 1, 8);
      join
      host_wait(800);
      line_burst[0] = 1'b1;
      line_hold[0]  = 1'b0;
      host_wait(30);
      for (int h = 8; h < HOST_COUNT; h++) begin
        rsp_slots[h] = (h < 10) ? 0 : 64;
        withhold_until[h] = 0;
      end
    end else begin
      empty_credits(0, 0);
      send_reads(0, 0, 0, 120);
      host_wait(1500);
      drain(20000);
      rsp_slots[0] = 100;
      host_wait(300);
      line_hold[0] = 1'b1;
      send_reads(0, 0, 0, 100);
      host_wait(800);
      line_burst[0] = 1'b1;
      line_hold[0]  = 1'b0;
    end
    host_wait(1500);
    buffer_fills++;
    drain(60000);
    line_burst = '{default: 1'b0};
    for (int h = 0; h < HOSTS; h++) begin
      rsp_slots[h] = RSP_SLOTS;
    end
  endtask

  // Idle read latency through the port, over many clock phases
  task automatic measure_idle(int h);
    int uid;

    line_min = 4;
    line_max = 4;
    for (int i = 0; i < 60; i++) begin
      int t = pick_tag(h);
      host_wait(20 + int'(ctrl_rng.below(7)));
      directed_send(0, h, t, OPC_READ, 1'b0, OUT_OK, uid);
      idle_read_uid = uid;
      drain(2000);
    end
    idle_read_uid = 0;
    line_min = 10;
    line_max = 160;
  endtask

  // Random traffic with credit withholding and resets of either side
  task automatic random_phase(int cycles, bit with_resets);
    for (int h = 0; h < HOSTS; h++) begin
      rsp_slots[h] = 1 + int'(ctrl_rng.below(48));
    end
    bogus_lines += 20;
    traffic_on = 1'b1;
    for (int c = 0; c < cycles; c += 100) begin
      host_wait(100);
      for (int h = 0; h < HOSTS; h++) begin
        if (ctrl_rng.chance(4)) begin
          withhold_until[h] = host_cycle + 50 + ctrl_rng.below(800);
        end
      end
      if (with_resets && ctrl_rng.chance(3)) begin
        unique case (ctrl_rng.below(
            3
        ))
          0: host_reset();
          1: core_reset();
          default: enable_toggle();
        endcase
        wait_ready();
      end
    end
  endtask

  function automatic void check_credits_home();
    for (int h = 0; h < HOSTS; h++) begin
      for (int c = 0; c < 2; c++) begin
        if (held[h][c] != advertised[h][c]) begin
          $fatal(1, "tb: host %0d class %0d holds %0d credits after the drain, expected %0d", h, c,
                 held[h][c], advertised[h][c]);
        end
      end
      if (outstanding[h] != 0) begin
        $fatal(1, "tb: host %0d has %0d reads never retired", h, outstanding[h]);
      end
    end
  endfunction

  int phase_short = 20000;
  int phase_long = 60000;

  initial begin
    int h0;

    if ($test$plusargs("short")) begin
      phase_short = 2000;
      phase_long  = 4000;
    end

    h0 = SWITCHED ? 3 : 0;
    for (int h = 0; h < HOSTS; h++) begin
      granted_out[h] = 0;
      rsp_slots[h] = RSP_SLOTS;
      withhold_until[h] = 0;
      stall_host[h] = 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        quarantine[h][t] = 0;
        tag_lane[h][t]   = 0;
      end
    end
    host_rst_n = 1'b0;
    core_rst_n = 1'b0;
    enable = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      out_valid[l]  = 1'b0;
      line_hold[l]  = 1'b0;
      line_burst[l] = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      stage1_valid[l] = 1'b0;
      stage1_uid[l]   = 0;
    end
    host_wait(5);
    host_rst_n <= 1'b1;
    repeat (3) @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (20) @(posedge core_clk);
    enable <= 1'b1;
    wait_ready();
    host_wait(200);
    if (SWITCHED) begin
      for (int h = HOST_COUNT; h < HOSTS; h++) begin
        if (held[h][0] != advertised[h][0]) begin
          $fatal(1, "tb: host %0d got %0d of its %0d credits before the count was lowered", h,
                 held[h][0], advertised[h][0]);
        end
      end
      count_now = HOST_COUNT;
    end

    $display("tb: idle latency");
    measure_idle(h0);
    host_wait(50);
    check_credits_home();

    $display("tb: random traffic");
    random_phase(phase_short, 1'b0);
    drain(40000);
    for (int h = 0; h < HOSTS; h++) begin
      rsp_slots[h] = RSP_SLOTS;
    end
    host_wait(50);
    check_credits_home();

    $display("tb: latency class first");
    check_latency_first(h0);
    if (SWITCHED) begin
      check_latency_first(1);
    end

    $display("tb: latency-class line rotation");
    check_line_rotation(h0);
    if (SWITCHED) begin
      check_line_rotation(9);
    end

    $display("tb: malformed messages");
    check_malformed(h0);

    $display("tb: credit overflow");
    check_overflow(h0);
    host_wait(50);
    check_credits_home();

    $display("tb: credit overrun after admission");
    check_overrun(h0, 1, 1'b0);
    check_overrun(h0, 0, 1'b1);
    host_wait(50);
    check_credits_home();

    if (SWITCHED) begin
      $display("tb: blocked host");
      check_isolation(5, 6);
      host_wait(50);
      check_credits_home();
    end

    $display("tb: response buffer and crossing full");
    check_buffer_full();
    host_wait(50);
    check_credits_home();

    $display("tb: host-side reset in traffic");
    traffic_on = 1'b1;
    host_wait(1500);
    host_reset();
    wait_ready();
    host_wait(1500);
    drain(40000);
    host_wait(50);
    check_credits_home();
    traffic_on = 1'b1;
    $display("tb: core reset in traffic");
    host_wait(500);
    core_reset();
    wait_ready();
    host_wait(1500);

    $display("tb: enable cleared in traffic");
    host_wait(500);
    enable_toggle();
    wait_ready();
    host_wait(1500);
    drain(40000);
    host_wait(50);
    check_credits_home();

    $display("tb: random traffic with resets");
    random_phase(phase_long, 1'b1);
    drain(40000);
    host_wait(500);
    check_credits_home();

    // ---- Closing checks ----
    if ((case_opcode == 0) || (case_class == 0) || (case_tag == 0) || (SWITCHED && (case_host == 0)) ||
        (SWITCHED && (case_pair == 0))) begin
      $fatal(
          1,
          "tb: a malformed case was not exercised (opcode %0d class %0d host %0d tag %0d pair %0d)",
          case_opcode, case_class, case_host, case_tag, case_pair);
    end
    if ((host_resets < 1) || (core_resets < 1) || (first_answered < 2)) begin
      $fatal(1, "tb: resets %0d host %0d core, first messages answered %0d", host_resets,
             core_resets, first_answered);
    end
    if (overrun_checks != 2) begin
      $fatal(1, "tb: %0d credit overrun checks ran, expected 2", overrun_checks);
    end
    if (protocol_seen != overflow_sent) begin
      $fatal(1, "tb: %0d protocol errors for %0d messages beyond the credits", protocol_seen,
             overflow_sent);
    end
    if ((bogus_sent == 0) || (buffer_fills == 0)) begin
      $fatal(1, "tb: %0d untracked lines sent, %0d buffer fills", bogus_sent, buffer_fills);
    end
    if (idle_samples == 0) begin
      $fatal(1, "tb: no idle latency sample");
    end
    $display(
        "tb: %0d messages, %0d answered (%0d read, %0d write, %0d malformed, %0d access, %0d poison)",
        sent_count, answered, answered_read, answered_write, answered_malformed, answered_access,
        answered_poison);
    $display(
        "tb: cases opcode %0d class %0d host %0d tag %0d pair %0d, overflow %0d, order checks %0d, rotation checks %0d",
        case_opcode, case_class, case_host, case_tag, case_pair, overflow_sent, order_checks,
        rotation_checks);
    $display(
        "tb: resets host %0d core %0d enable %0d, first messages %0d sent %0d answered, latency samples %0d (%0d lost to a core reset), retires %0d",
        host_resets, core_resets, enable_toggles, first_sent, first_answered, lat_checked,
        lat_skipped, retire_count);
    $display("tb: idle request to o_dec_valid %.2f..%.2f core cycles",
             real'(req_latency_min) / CORE_PERIOD, real'(req_latency_max) / CORE_PERIOD);
    $display("tb: idle line to o_rsp_valid %.2f..%.2f core cycles",
             real'(rsp_latency_min) / CORE_PERIOD, real'(rsp_latency_max) / CORE_PERIOD);
    $display("tb: %0d flushes, %0d lines for tags not in flight", flushes_seen, bogus_sent);
    $display("tb: seed %0d", seed);
    $display("TEST PASSED");
    $finish;
  end

endmodule
