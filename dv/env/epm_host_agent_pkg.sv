// ============================================================================
// epm_host_agent_pkg.sv  Host port driver, monitor and request sources
// ============================================================================

package epm_host_agent_pkg;

  import epm_pkg::*;
  import epm_tb_pkg::*;
  import epm_scoreboard_pkg::*;

  // ==========================================================================
  // Request sources
  // ==========================================================================

  // The driver asks for the next request of a lane whenever that lane has
  // none waiting.
  virtual class epm_host_source;
    pure virtual function epm_host_req next(input int lane, input realtime now);

    // Requests still to be handed out
    virtual function int pending();
      return 0;
    endfunction
  endclass

  // Requests queued by a directed test, one queue per lane
  class epm_queue_source extends epm_host_source;
    epm_host_req items[LANES_MAX][$];

    function void push(input int lane, input epm_host_req req);
      items[lane].push_back(req);
    endfunction

    function int size();
      int total = 0;
      foreach (items[lane]) total += items[lane].size();
      return total;
    endfunction

    virtual function int pending();
      return size();
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      if (items[lane].size() == 0) return null;
      return items[lane].pop_front();
    endfunction
  endclass

  // ==========================================================================
  // Backpressure settings
  // ==========================================================================

  class epm_host_knobs;
    int rsp_slots;
    int hold_min;
    int hold_max;
    int stall_percent;
    int stall_max;

    function new();
      rsp_slots     = 16;
      hold_min      = 0;
      hold_max      = 0;
      stall_percent = 0;
      stall_max     = 0;
    endfunction
  endclass

  // Message or credit seen on a lane, numbered by the host cycle it was
  // present in
  typedef struct {
    longint           cycle;
    int               lane;
    bit               credit;
    int               host;
    int               cls;
    int               tag;
    logic [OPC_W-1:0] opcode;
  } epm_lane_event_t;

  // Response slot freed by the host at a given time
  typedef struct {
    realtime at;
    int      lane;
    int      host;
  } epm_slot_release_t;

  // ==========================================================================
  // Agent: every lane of one host port
  // ==========================================================================

  class epm_host_agent;
    virtual epm_host_if vif      [LANES_MAX];
    int                 lanes;
    int                 port;
    bit                 direct;
    int                 host_ids [$];
    epm_scoreboard      sb;
    epm_host_source     source;
    epm_host_knobs      knobs;
    epm_random          random;

    // Credits advertised at port ready, from the setup, and response slots
    // of single hosts that differ from the knobs
    int                 credit_limit[MAX_HOSTS][2];
    int                 host_rsp_slots[MAX_HOSTS];

    // ---- Port state ----
    bit                 ready;
    // Request credits belong to a host and class, whichever lane returned
    // them, and are spent on any lane.
    int                 credits     [MAX_HOSTS][2];
    int                 rsp_held    [MAX_HOSTS];
    int                 rsp_to_grant[LANES_MAX][MAX_HOSTS];
    int                 grant_next  [LANES_MAX];
    epm_slot_release_t  releases    [$];
    int                 stall_left;
    int                 tag_busy    [MAX_HOSTS][TAGS];
    int                 tags_in_use;
    epm_host_req        waiting     [LANES_MAX];
    epm_host_req        urgent      [$];
    // Messages driven while the port is down, to show that none is taken
    epm_host_req        probes      [$];
    bit                 paused;
    // Hosts that grant no response credits for now
    bit                 withhold    [MAX_HOSTS];
    // Credits still to come of each advertisement, and the arrival times of
    // the credits returned after it while log_returns is set
    int                 adverts_left[MAX_HOSTS][2];
    bit                 log_returns;
    realtime            returns     [MAX_HOSTS][2][$];
    // Credits received and spent since the port became ready
    int                 credits_got  [MAX_HOSTS][2];
    int                 credits_spent[MAX_HOSTS][2];
    // Largest excess of held over advertised credits reported so far
    int                 excess_seen  [MAX_HOSTS][2];
    // Host edges seen. The host cycle that begins at an edge carries the
    // count of that edge.
    longint             host_cycle;
    realtime            cycle_start;
    // Messages and credits of every lane while log_lanes is set
    bit                 log_lanes;
    epm_lane_event_t    lane_events[$];

    // ---- Observations ----
    int                 sent_count;
    int                 responses;
    int                 ready_rises;
    realtime            ready_time;
    realtime            first_credit_time[MAX_HOSTS][2];
    realtime            first_send_time;
    int                 first_send_lane;
    int                 first_send_host;
    int                 first_send_class;

    function new(input int port, input bit direct, input epm_scoreboard sb);
      this.port   = port;
      this.direct = direct;
      this.sb     = sb;
      lanes       = 0;
      knobs       = new();
      random      = new(32'(port));
      source      = null;
      sent_count  = 0;
      responses   = 0;
      ready_rises = 0;
      paused      = 1'b0;
      log_returns = 1'b0;
      log_lanes   = 1'b0;
      host_cycle  = 0;
      cycle_start = 0.0;
      foreach (credit_limit[host, cls]) credit_limit[host][cls] = 0;
      foreach (host_rsp_slots[host]) host_rsp_slots[host] = -1;
      foreach (waiting[lane]) waiting[lane] = null;
      lose_port();
    endfunction

    function void add_lane(input virtual epm_host_if lane_vif);
      vif[lanes] = lane_vif;
      lanes++;
    endfunction

    function void lose_port();
      ready       = 1'b0;
      stall_left  = 0;
      tags_in_use = 0;
      releases.delete();
      foreach (credits[host, cls]) credits[host][cls] = 0;
      foreach (rsp_to_grant[lane, host]) rsp_to_grant[lane][host] = 0;
      foreach (rsp_held[host]) rsp_held[host] = 0;
      foreach (grant_next[lane]) grant_next[lane] = 0;
      foreach (tag_busy[host, tag]) tag_busy[host][tag] = 0;
    endfunction

    function bit idle();
      bit busy;
      busy = tags_in_use != 0 || urgent.size() != 0;
      for (int lane = 0; lane < lanes; lane++) busy |= waiting[lane] != null;
      return !busy;
    endfunction

    // A paused agent hands out nothing, so its source does not count.
    function bit has_waiting();
      bit busy;
      busy = urgent.size() != 0 || (source != null && !paused && source.pending() != 0);
      for (int lane = 0; lane < lanes; lane++) busy |= waiting[lane] != null;
      return busy;
    endfunction

    // The first request after the port became ready went out in the host
    // cycle in which the first credit of its host and class arrived
    function bit first_access_prompt();
      if (first_send_class < 0) return 1'b0;
      return first_send_time == first_credit_time[first_send_host][first_send_class];
    endfunction

    static function string class_text(input int cls);
      if (cls == int'(CLASS_LAT)) return "latency";
      return "bandwidth";
    endfunction

    // Host of the lane's credits and responses in the direct build
    local function int lane_host(input int lane, input epm_host_t field);
      return direct ? port : int'(field);
    endfunction

    task run();
      for (int lane = 0; lane < lanes; lane++) begin
        vif[lane].cb.req_valid        <= 1'b0;
        vif[lane].cb.req_msg          <= '0;
        vif[lane].cb.rsp_credit_valid <= 1'b0;
        vif[lane].cb.rsp_credit_host  <= '0;
      end
      forever begin
        @(vif[0].cb);
        cycle();
      end
    endtask

    // ========================================================================
    // One host cycle
    // ========================================================================

    local function void cycle();
      realtime now;
      now         = $realtime;
      host_cycle++;
      cycle_start = now;
      if (log_lanes) watch_lanes();

      // The outputs mean nothing until the host side has seen its reset
      if (vif[0].cb.rst_n !== 1'b1 || vif[0].cb.port_ready !== 1'b1) begin
        if (ready) begin
          sb.abandon(port, now);
          lose_port();
        end
        for (int lane = 0; lane < lanes; lane++) begin
          if (vif[0].cb.rst_n === 1'b1 && vif[lane].cb.rsp_valid === 1'b1) begin
            epm_log::error($sformatf("port %0d lane %0d response while o_port_ready is low", port,
                                     lane));
          end
          vif[lane].cb.req_valid        <= 1'b0;
          vif[lane].cb.rsp_credit_valid <= 1'b0;
        end
        if (probes.size() != 0) send_probe(probes.pop_front(), now);
        return;
      end
      if (!ready) begin
        ready       = 1'b1;
        ready_rises++;
        ready_time  = now;
        foreach (first_credit_time[host, cls]) first_credit_time[host][cls] = NEVER;
        foreach (adverts_left[host, cls]) adverts_left[host][cls] = credit_limit[host][cls];
        foreach (credits_got[host, cls]) begin
          credits_got[host][cls]   = 0;
          credits_spent[host][cls] = 0;
          excess_seen[host][cls]   = 0;
        end
        first_send_time  = NEVER;
        first_send_class = -1;
        grant_initial();
        sb.ready(port, now);
        hint_start(now);
      end

      for (int lane = 0; lane < lanes; lane++) begin
        take_credit(lane, now);
        take_response(lane, now);
      end
      free_slots(now);
      if (stall_left > 0) begin
        stall_left--;
      end else if (knobs.stall_percent > 0 && random.chance(knobs.stall_percent)) begin
        stall_left = random.range(1, knobs.stall_max);
      end
      for (int lane = 0; lane < lanes; lane++) begin
        grant_response_credit(lane);
        send_request(lane, now);
      end
    endfunction

    local function void hint_start(input realtime now);
      int total;
      total = 0;
      foreach (host_ids[index]) begin
        total += credit_limit[host_ids[index]][CLASS_LAT] + credit_limit[host_ids[index]][CLASS_BW];
      end
      foreach (host_ids[index]) begin
        sb.hints.port_up(host_ids[index], credit_limit[host_ids[index]][CLASS_LAT],
                         credit_limit[host_ids[index]][CLASS_BW], total, now);
      end
    endfunction

    // Each host's response slots are split over the lanes
    local function void grant_initial();
      int slots;
      foreach (host_ids[index]) begin
        slots = host_rsp_slots[host_ids[index]];
        if (slots < 0) slots = knobs.rsp_slots;
        for (int slot = 0; slot < slots; slot++) rsp_to_grant[slot % lanes][host_ids[index]]++;
      end
    endfunction

    local function void take_credit(input int lane, input realtime now);
      epm_credit_t credit;
      int          cls;
      int          host;
      if (vif[lane].cb.req_credit_valid !== 1'b1) return;
      credit = vif[lane].cb.req_credit;
      cls    = int'(credit.cls);
      host   = int'(credit.host);
      if (direct && host != port) begin
        epm_log::error($sformatf("port %0d credit names host %0d", port, host));
        host = port;
      end
      if (first_credit_time[host][cls] == NEVER) first_credit_time[host][cls] = now;
      if (adverts_left[host][cls] > 0) adverts_left[host][cls]--;
      else if (log_returns) returns[host][cls].push_back(now);
      credits[host][cls]++;
      credits_got[host][cls]++;
      sb.hints.credit(host, epm_class_e'(cls));
      if (credits[host][cls] - credit_limit[host][cls] > excess_seen[host][cls]) begin
        excess_seen[host][cls] = credits[host][cls] - credit_limit[host][cls];
        epm_log::error($sformatf("port %0d host %0d holds %0d %s credits, more than the %0d advertised (%0d received against %0d spent)",
                                 port, host, credits[host][cls], class_text(cls),
                                 credit_limit[host][cls], credits_got[host][cls],
                                 credits_spent[host][cls]));
      end
    endfunction

    local function void take_response(input int lane, input realtime now);
      epm_rsp_msg_t      rsp;
      int                host;
      epm_slot_release_t release_at;
      if (vif[lane].cb.rsp_valid !== 1'b1) return;
      rsp  = vif[lane].cb.rsp_msg;
      host = $isunknown(rsp.host) ? 0 : lane_host(lane, rsp.host);
      responses++;
      if (rsp_held[host] == 0) begin
        epm_log::error($sformatf("port %0d lane %0d response for host %0d without a response credit",
                                 port, lane, host));
      end else begin
        rsp_held[host]--;
      end
      if (!$isunknown(rsp.tag) && tag_busy[host][rsp.tag] > 0) begin
        tag_busy[host][rsp.tag]--;
        if (tag_busy[host][rsp.tag] == 0) tags_in_use--;
      end
      sb.response(port, lane, rsp, now);

      // The slot frees after the host has consumed the response
      release_at.at   = now + random.range(knobs.hold_min, knobs.hold_max) * HOST_PERIOD_PS;
      release_at.lane = lane;
      release_at.host = host;
      releases.push_back(release_at);
    endfunction

    local function void free_slots(input realtime now);
      for (int index = releases.size() - 1; index >= 0; index--) begin
        if (releases[index].at <= now) begin
          rsp_to_grant[releases[index].lane][releases[index].host]++;
          releases.delete(index);
        end
      end
    endfunction

    local function void grant_response_credit(input int lane);
      int host;
      vif[lane].cb.rsp_credit_valid <= 1'b0;
      if (stall_left > 0) return;
      for (int step = 0; step < MAX_HOSTS; step++) begin
        host = (grant_next[lane] + step) % MAX_HOSTS;
        if (rsp_to_grant[lane][host] > 0 && !withhold[host]) begin
          vif[lane].cb.rsp_credit_valid <= 1'b1;
          vif[lane].cb.rsp_credit_host  <= epm_host_t'(host);
          rsp_to_grant[lane][host]--;
          rsp_held[host]++;
          grant_next[lane] = (host + 1) % MAX_HOSTS;
          return;
        end
      end
    endfunction

    local function epm_req_msg_t message(input epm_host_req req);
      epm_req_msg_t msg;
      msg.opcode = req.opcode;
      msg.host   = req.host;
      msg.tag    = epm_tag_t'(req.tag);
      msg.cls    = req.cls;
      msg.addr   = req.addr;
      msg.data   = req.data;
      return msg;
    endfunction

    local function int free_tag(input int host);
      int start;
      int tag;
      start = random.range(0, TAGS - 1);
      for (int step = 0; step < TAGS; step++) begin
        tag = (start + step) % TAGS;
        if (tag_busy[host][tag] == 0) return tag;
      end
      return -1;
    endfunction

    // A probe holds no credit and marks no tag, so the scoreboard expects no
    // response to it.
    local function void send_probe(input epm_host_req req, input realtime now);
      int lane;
      lane          = (req.lane < 0) ? 0 : req.lane;
      req.no_credit = 1'b1;
      req.port      = port;
      req.lane      = lane;
      req.sent      = now;
      if (direct && !req.keep_host) req.host = epm_host_t'(port);
      vif[lane].cb.req_valid <= 1'b1;
      vif[lane].cb.req_msg   <= message(req);
      sb.sent(port, lane, req);
    endfunction

    local function void send_request(input int lane, input realtime now);
      epm_host_req req;
      int          cls;
      int          host;
      int          tag;
      vif[lane].cb.req_valid <= 1'b0;
      if (waiting[lane] == null && urgent.size() != 0 && (urgent[0].lane < 0 ||
                                                          urgent[0].lane == lane)) begin
        waiting[lane] = urgent.pop_front();
      end
      if (waiting[lane] == null && source != null && !paused) waiting[lane] = source.next(lane, now);
      req = waiting[lane];
      if (req == null) return;
      if (direct && !req.keep_host) req.host = epm_host_t'(port);
      host = direct ? port : int'(req.host);
      cls  = int'(req.cls);
      if (credits[host][cls] == 0 && !req.no_credit) return;
      tag = (req.tag >= 0) ? req.tag : free_tag(host);
      if (tag < 0) return;

      // A message meant to go without a credit goes as an ordinary one when
      // a credit of its class has come back in the meantime, since the port
      // cannot tell the two apart.
      if (req.no_credit && credits[host][cls] != 0) begin
        epm_log::error($sformatf("port %0d host %0d holds %0d %s credits, so %s cannot go without one",
                                 port, host, credits[host][cls], class_text(cls),
                                 req.text()));
        req.no_credit = 1'b0;
      end

      req.tag    = tag;
      req.port   = port;
      req.lane   = lane;
      req.sent   = now;
      req.number = sent_count;
      if (!req.no_credit) begin
        credits[host][cls]--;
        credits_spent[host][cls]++;
        if (tag_busy[host][tag] == 0) tags_in_use++;
        tag_busy[host][tag]++;
      end
      if (first_send_time == NEVER) begin
        first_send_time  = now;
        first_send_lane  = lane;
        first_send_host  = host;
        first_send_class = cls;
      end
      vif[lane].cb.req_valid <= 1'b1;
      vif[lane].cb.req_msg   <= message(req);
      sent_count++;
      sb.sent(port, lane, req);
      waiting[lane] = null;
    endfunction

    // ========================================================================
    // Exact host cycles
    // ========================================================================

    local function void watch_lanes();
      epm_lane_event_t seen;
      epm_req_msg_t    msg;
      epm_credit_t     credit;
      for (int lane = 0; lane < lanes; lane++) begin
        if (vif[lane].mon_cb.req_valid === 1'b1) begin
          msg         = vif[lane].mon_cb.req_msg;
          seen.cycle  = host_cycle - 1;
          seen.lane   = lane;
          seen.credit = 1'b0;
          seen.host   = lane_host(lane, msg.host);
          seen.cls    = int'(msg.cls);
          seen.tag    = int'(msg.tag);
          seen.opcode = msg.opcode;
          lane_events.push_back(seen);
        end
        if (vif[lane].mon_cb.req_credit_valid === 1'b1) begin
          credit      = vif[lane].mon_cb.req_credit;
          seen.cycle  = host_cycle - 1;
          seen.lane   = lane;
          seen.credit = 1'b1;
          seen.host   = lane_host(lane, credit.host);
          seen.cls    = int'(credit.cls);
          seen.tag    = -1;
          seen.opcode = '0;
          lane_events.push_back(seen);
        end
      end
    endfunction

    // Returns in the middle of the first host cycle in which a credit of the
    // host and class is presented, with its lane, or with lane -1 after the
    // timeout. A message can still be placed in that cycle with send_now.
    task wait_presented(input int host, input epm_class_e cls, input int timeout_cycles,
                        output int lane, output longint cycle);
      epm_credit_t credit;
      lane  = -1;
      cycle = -1;
      for (int waited = 0; waited <= timeout_cycles; waited++) begin
        @(negedge vif[0].i_clk);
        for (int index = 0; index < lanes; index++) begin
          credit = vif[index].req_credit;
          if (vif[index].req_credit_valid === 1'b1 && lane_host(index, credit.host) == host &&
              credit.cls == cls) begin
            lane  = index;
            cycle = host_cycle;
            return;
          end
        end
      end
    endtask

    // Places a message in the current host cycle from the middle of it. The
    // credits held are those presented before this cycle, so a credit
    // presented in this cycle does not pay for the message, which then goes
    // without a credit.
    function void send_now(input int lane, input epm_host_req req);
      int host;
      int cls;
      if (vif[lane].req_valid === 1'b1) begin
        epm_log::error($sformatf("port %0d lane %0d already carries a message in host cycle %0d",
                                 port, lane, host_cycle));
        return;
      end
      if (direct && !req.keep_host) req.host = epm_host_t'(port);
      host = direct ? port : int'(req.host);
      cls  = int'(req.cls);
      if (req.tag < 0) req.tag = free_tag(host);
      if (req.tag < 0) begin
        epm_log::error($sformatf("port %0d host %0d has no free tag for %s", port, host, req.text()));
        return;
      end
      req.no_credit = credits[host][cls] == 0;
      req.port      = port;
      req.lane      = lane;
      req.sent      = cycle_start;
      req.number    = sent_count;
      if (!req.no_credit) begin
        credits[host][cls]--;
        credits_spent[host][cls]++;
        if (tag_busy[host][req.tag] == 0) tags_in_use++;
        tag_busy[host][req.tag]++;
      end
      vif[lane].req_valid = 1'b1;
      vif[lane].req_msg   = message(req);
      sent_count++;
      sb.sent(port, lane, req);
    endfunction
  endclass

endpackage
