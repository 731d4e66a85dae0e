// ============================================================================
// epm_scoreboard_pkg.sv  Response checks against the pool model
// ============================================================================

package epm_scoreboard_pkg;

  import epm_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;

  // ==========================================================================
  // Records
  // ==========================================================================

  class epm_pending;
    epm_host_req  req;
    int           host;
    int           stream;
    epm_decode_t  decode;
    bit           decode_error;
    bit           read_open;
    epm_write_rec write;
  endclass

  // Latency of one OK read as the host saw it
  typedef struct {
    int      host;
    int      lane;
    realtime sent;
    realtime answered;
  } epm_lat_rec_t;

  class epm_sentinel;
    int             sc;
    epm_dram_addr_t dram;
    epm_burst_t     burst;
    string          what;
  endclass

  // ==========================================================================
  // Load hint bounds
  // ==========================================================================

  // A request counts in its host's hint HINT_IN_CYCLES core cycles after it
  // is driven: one host cycle to the edge that samples it, at most 6.2 core
  // cycles of crossing into the pool (specification, section 10), one cycle
  // until it is counted and the two cycles by which the hint lags its inputs
  // (section 12.3), 10.4 in all, with one more for placing a time in a core
  // cycle. A credit is seen by the host at most HINT_OUT_CYCLES after its
  // grant, plus one host cycle for every credit of the port that may queue
  // ahead of it: three cycles to its push, 3.6 of crossing and one host
  // cycle to the sampling edge (section 10), 8.8 in all, rounded up, with
  // one more likewise.
  localparam int HINT_IN_CYCLES  = 12;
  localparam int HINT_OUT_CYCLES = 10;
  localparam int HINT_LAG_CYCLES = 128;
  localparam int HINT_RING       = 16384;
  localparam int LINE_TOKENS     = 256;

  // Read entries that may be in use besides host reads (one scrub line), and
  // write entries that may all be in use
  localparam int HINT_SCRUB_READS   = 1;
  localparam int HINT_WRITE_ENTRIES = SUBCHANNELS * PART_ENTRIES;

  typedef struct {
    int      host;
    int      hint;
    realtime sent;
    realtime at;
  } epm_hint_rec_t;

  // Request that passes checks 1 to 6, and the extent that check 7 reads
  typedef struct {
    realtime sent;
    int      extent;
  } epm_hint_sent_t;

  // Pool level of section 12.3 for Q requests against C credits
  function automatic int pool_level(input int queued, input int credits);
    if (queued > 0 && 4 * queued >= 3 * credits) return 3;
    if (queued > 0 && 4 * queued >= 2 * credits) return 2;
    if (queued > 0 && 4 * queued >= credits) return 1;
    return 0;
  endfunction

  // Every core cycle each host gets an upper bound of its hint, and, one lag
  // later, a lower bound. A response is checked against the bounds of every
  // cycle from its request's send to its arrival.
  class epm_hint_check;
    epm_pool_model   model;
    int              hosts;

    longint          cycle;
    realtime         now;

    // ---- Per host, since its port last became ready ----
    bit              up          [MAX_HOSTS];
    realtime         up_since    [MAX_HOSTS];
    int              port_total  [MAX_HOSTS];
    int              credit_cap  [MAX_HOSTS][2];
    int              sent_all    [MAX_HOSTS][2];
    int              sent_early  [MAX_HOSTS][2];
    epm_hint_sent_t  sent_ok     [MAX_HOSTS][2][$];
    int              credits_seen[MAX_HOSTS][2];
    int              bw_last     [MAX_HOSTS];
    longint          token_sum   [MAX_HOSTS];
    longint          token_dip   [MAX_HOSTS];

    // ---- Host reads that may hold a tracker entry ----
    int              reads_open;
    realtime         read_release[$];
    int              reads_lost  [MAX_HOSTS];

    // ---- Shadow commits ----
    realtime         commit_seen;
    bit              commit_open;
    realtime         commit_end;

    // ---- Bounds by cycle, and responses waiting for them ----
    byte             bound_hi    [MAX_HOSTS][HINT_RING];
    byte             bound_lo    [MAX_HOSTS][HINT_RING];
    epm_hint_rec_t   waiting     [$];

    // ---- Results ----
    int              checked;
    int              bound_below_severe;
    int              bound_above_light;
    int              skipped_long;
    int              errors;

    function new(input epm_pool_model model);
      this.model  = model;
      hosts       = model.build_hosts;
      cycle       = 0;
      now         = 0.0;
      reads_open  = 0;
      commit_seen = model.config_from;
      commit_open = 1'b0;
      commit_end  = 0.0;
      checked            = 0;
      bound_below_severe = 0;
      bound_above_light  = 0;
      skipped_long       = 0;
      errors             = 0;
      foreach (up[host]) begin
        up[host]         = 1'b0;
        reads_lost[host] = 0;
      end
      foreach (bound_hi[host, index]) begin
        bound_hi[host][index] = 3;
        bound_lo[host][index] = 0;
      end
    endfunction

    // ========================================================================
    // Port events
    // ========================================================================

    function void port_up(input int host, input int credits_lat, input int credits_bw,
                          input int total, input realtime at);
      up[host]                    = 1'b1;
      up_since[host]              = at;
      port_total[host]            = total;
      credit_cap[host][CLASS_LAT] = credits_lat;
      credit_cap[host][CLASS_BW]  = credits_bw;
      for (int cls = 0; cls < 2; cls++) begin
        sent_all[host][cls]     = 0;
        sent_early[host][cls]   = 0;
        credits_seen[host][cls] = 0;
        sent_ok[host][cls].delete();
      end
      bw_last[host]   = 0;
      token_sum[host] = 0;
      token_dip[host] = 0;
      reads_open -= reads_lost[host];
      reads_lost[host] = 0;
    endfunction

    // Reads of a port that went down hold their entries until it is ready again
    function void port_down(input int host, input int reads);
      up[host] = 1'b0;
      reads_lost[host] += reads;
    endfunction

    function void sent(input int host, input epm_class_e cls, input bit passes_decode,
                       input bit is_read, input int extent, input realtime at);
      sent_all[host][cls]++;
      if (passes_decode) sent_ok[host][cls].push_back('{at, extent});
      if (passes_decode && is_read) reads_open++;
    endfunction

    function void credit(input int host, input epm_class_e cls);
      credits_seen[host][cls]++;
    endfunction

    // A read entry may be freed some cycles after its response left
    function void read_answered(input realtime at);
      read_release.push_back(at + 16 * CORE_PERIOD_PS);
    endfunction

    function void response(input int host, input int hint, input realtime sent,
                           input realtime at);
      waiting.push_back('{host, hint, sent, at});
    endfunction

    // ========================================================================
    // Bounds of one cycle
    // ========================================================================

    local function int out_cycles(input int host);
      return HINT_OUT_CYCLES + (12 * port_total[host] + 9) / 10;
    endfunction

    // Requests of the host that may be in the pool now
    local function int queued_max(input int host, input int cls);
      return sent_all[host][cls] - ((credits_seen[host][cls] > credit_cap[host][cls]) ?
                                    credits_seen[host][cls] - credit_cap[host][cls] : 0);
    endfunction

    local function int upper_bound(input int host);
      int     queued;
      int     tokens;
      int     tracker;
      longint depth;
      longint bucket;
      if (!up[host]) return 3;
      queued = queued_max(host, CLASS_LAT) + queued_max(host, CLASS_BW);

      // Lowest bucket: every request that may have been admitted spends,
      // the credits outstanding at the start of a span included
      depth  = longint'(model.token_depth[host]) * LINE_TOKENS;
      bucket = depth - longint'(credit_cap[host][CLASS_BW]) * LINE_TOKENS + token_dip[host];
      if (-longint'(1 + credit_cap[host][CLASS_BW]) * LINE_TOKENS + token_sum[host] < bucket) begin
        bucket = -longint'(1 + credit_cap[host][CLASS_BW]) * LINE_TOKENS + token_sum[host];
      end
      if (depth < bucket) bucket = depth;
      tokens = 0;
      if (queued_max(host, CLASS_BW) > 0 && (commit_open || bucket < LINE_TOKENS)) begin
        tokens = (commit_open || model.cap_mode[host]) ? 2 : 1;
      end

      // Fewest free entries: every write entry and every open host read used
      tracker = 0;
      if (TRACKER_ENTRIES - HINT_WRITE_ENTRIES - HINT_SCRUB_READS - reads_open < 64) tracker = 1;
      if (TRACKER_ENTRIES - HINT_WRITE_ENTRIES - HINT_SCRUB_READS - reads_open < 16) tracker = 2;

      return max3(pool_level(queued, credit_cap[host][CLASS_LAT] + credit_cap[host][CLASS_BW]),
                  tokens, tracker);
    endfunction

    // A request answered ACCESS by check 7 at decode never enters the pool
    // (section 2.5), so only a request whose host owned the extent over the
    // whole span in which it may have been decoded counts as pooled. Its
    // credit still comes back, so leaving it out errs low.
    local function bit surely_pooled(input int host, input epm_hint_sent_t item);
      bit ok;
      bit refused;
      model.access_window(item.extent, host, item.sent,
                          item.sent + HINT_IN_CYCLES * CORE_PERIOD_PS, ok, refused);
      return ok && !refused;
    endfunction

    // Pool level from requests certainly pooled at now - out_cycles
    local function int lower_bound(input int host, input bit commit_near);
      realtime        at;
      realtime        adverts;
      int             queued;
      int             returned;
      epm_hint_sent_t item;
      if (!up[host] || commit_near) return 0;
      at      = now - out_cycles(host) * CORE_PERIOD_PS;
      adverts = up_since[host] + (1.2 * port_total[host] + HINT_OUT_CYCLES) * CORE_PERIOD_PS;
      if (at - HINT_IN_CYCLES * CORE_PERIOD_PS < adverts) return 0;
      queued = 0;
      for (int cls = 0; cls < 2; cls++) begin
        while (sent_ok[host][cls].size() != 0 &&
               sent_ok[host][cls][0].sent <= at - HINT_IN_CYCLES * CORE_PERIOD_PS) begin
          item = sent_ok[host][cls].pop_front();
          if (surely_pooled(host, item)) sent_early[host][cls]++;
        end
        returned = credits_seen[host][cls] - credit_cap[host][cls];
        if (sent_early[host][cls] > returned) queued += sent_early[host][cls] - returned;
      end
      return pool_level(queued, credit_cap[host][CLASS_LAT] + credit_cap[host][CLASS_BW]);
    endfunction

    static function int max3(input int first, input int second, input int third);
      int value;
      value = first;
      if (second > value) value = second;
      if (third > value) value = third;
      return value;
    endfunction

    // Commits restart the token spans
    function void sync_commit();
      if (model.config_from != commit_seen) begin
        commit_seen = model.config_from;
        commit_open = 1'b1;
        foreach (token_sum[host]) begin
          token_sum[host] = 0;
          token_dip[host] = 0;
        end
      end
      if (commit_open && model.configs.size() != 0 && model.configs[$].live_to != NEVER) begin
        commit_open = 1'b0;
        commit_end  = model.configs[$].live_to;
      end

    endfunction

    // One core cycle; commit_near is set while a request sent before the
    // last commit ended may still be in flight.
    function void tick(input realtime at, input bit commit_near);
      int bw_new;
      cycle++;
      now = at;

      while (read_release.size() != 0 && read_release[0] <= now) begin
        void'(read_release.pop_front());
        reads_open--;
      end

      for (int host = 0; host < hosts; host++) begin
        if (up[host]) begin
          bw_new          = sent_all[host][CLASS_BW] - bw_last[host];
          bw_last[host]   = sent_all[host][CLASS_BW];
          token_sum[host] += longint'(model.token_rate[host]) - longint'(bw_new) * LINE_TOKENS;
          token_dip[host] += longint'(model.token_rate[host]) - longint'(bw_new) * LINE_TOKENS;
          if (token_dip[host] > 0) token_dip[host] = 0;
        end
        bound_hi[host][cycle % HINT_RING] = byte'(upper_bound(host));
        bound_lo[host][cycle % HINT_RING] = 0;
        if (up[host]) begin
          bound_lo[host][(cycle - out_cycles(host)) % HINT_RING] =
              byte'(lower_bound(host, commit_open || commit_near));
        end
      end
      check_waiting();
    endfunction

    local function longint index_of(input realtime at);
      return cycle - longint'((now - at) / CORE_PERIOD_PS);
    endfunction

    local function void check_waiting();
      longint first;
      longint last;
      int     high;
      int     low;
      while (waiting.size() != 0 && index_of(waiting[0].at) + HINT_LAG_CYCLES <= cycle) begin
        first = index_of(waiting[0].sent) - 3;
        last  = index_of(waiting[0].at) + 1;
        if (last - first > HINT_RING - 2 * HINT_LAG_CYCLES || first < 1) begin
          skipped_long++;
          void'(waiting.pop_front());
          continue;
        end
        high = 0;
        low  = 3;
        for (longint index = first; index <= last; index++) begin
          if (bound_hi[waiting[0].host][index % HINT_RING] > high) begin
            high = bound_hi[waiting[0].host][index % HINT_RING];
          end
          if (bound_lo[waiting[0].host][index % HINT_RING] < low) begin
            low = bound_lo[waiting[0].host][index % HINT_RING];
          end
        end
        checked++;
        if (high < 3) bound_below_severe++;
        if (low > 0) bound_above_light++;
        if (waiting[0].hint > high || waiting[0].hint < low) begin
          errors++;
          epm_log::error($sformatf(
                         "host %0d response at %0t (request sent at %0t): load hint %0d, the rule allows %0d to %0d",
                         waiting[0].host, waiting[0].at, waiting[0].sent, waiting[0].hint, low,
                         high));
        end
        void'(waiting.pop_front());
      end
    endfunction

    function string summary();
      return $sformatf("%0d load hints checked (%0d bounded below severe, %0d above light), %0d with a window too long to check",
                       checked, bound_below_severe, bound_above_light, skipped_long);
    endfunction
  endclass

  // ==========================================================================
  // Token bucket of one host
  // ==========================================================================

  // Bucket of section 12.1 fed with the grants seen by the host, each known
  // only within a window of core cycles before its credit arrived. The level
  // kept is the highest the bucket can hold, so each spend is placed at the
  // earliest cycle of its window and the level is read at the latest. A
  // grant that returns no credit (dropped by a port reset in its grant
  // cycle) is not seen and leaves the level higher still.
  class epm_token_ref;
    longint  rate;
    longint  depth;
    realtime start;
    realtime spends[$];

    // The bucket is full at start
    function new(input int rate, input int depth_lines, input realtime start);
      this.rate  = longint'(rate);
      this.depth = longint'(depth_lines) * LINE_TOKENS;
      this.start = start;
    endfunction

    function void spend(input realtime earliest);
      spends.push_back(earliest < start ? start : earliest);
    endfunction

    // Highest level at a time, before any spend placed later. The gain is
    // taken over continuous time, and one cycle's gain more covers the
    // cycle in which the bucket is read.
    function real level_at(input realtime at);
      real     level;
      realtime last;
      realtime order[$];
      level = real'(depth);
      last  = start;
      order = spends;
      order.sort();
      foreach (order[index]) begin
        if (order[index] > at) break;
        level = level + real'(rate) * (order[index] - last) / CORE_PERIOD_PS;
        if (level > real'(depth)) level = real'(depth);
        level -= real'(LINE_TOKENS);
        last  = order[index];
      end
      level = level + real'(rate) * ((at - last) / CORE_PERIOD_PS + 1.0);
      if (level > real'(depth)) level = real'(depth);
      return level;
    endfunction

    // Most lines the bucket allows over a span that starts full
    function int allowed(input realtime at);
      return int'((real'(depth) + real'(rate) * ((at - start) / CORE_PERIOD_PS + 1.0)) /
                  real'(LINE_TOKENS) - 0.5);
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  class epm_scoreboard;
    epm_pool_model model;
    epm_backdoor   backdoor;
    int            ports;
    bit            direct;

    // Requests by host and tag; malformed ones do not hold their tag
    epm_pending    inflight  [MAX_HOSTS][TAGS];
    epm_pending    malformed [MAX_HOSTS][TAGS][$];
    epm_pending    abandoned [LANES_MAX][$];
    // Messages sent without a credit, which must be dropped unanswered
    int            uncredited[MAX_HOSTS][TAGS];

    // Lines the test has made uncorrectable, and lines it has corrupted
    bit            poisoned  [epm_dline_t];
    bit            corrupted [epm_dline_t];
    epm_sentinel   sentinels [$];

    // ---- Statistics ----
    int            sent_count;
    int            answered;
    int            status_count[4];
    int            reads_checked;
    int            writes_checked;
    int            abandoned_count;
    int            poison_seen;
    int            outstanding;
    realtime       last_response;
    realtime       answered_at [MAX_HOSTS][TAGS];
    realtime       read_latency_sum[2];
    realtime       read_latency_max[2];
    int            read_latency_count[2];
    int            commit_caught;
    int            uncredited_sent;
    int            host_answered[MAX_HOSTS];
    int            hint_count   [MAX_HOSTS][4];
    bit            keep_samples;
    epm_lat_rec_t  lat_samples  [$];

    bit            trace;
    epm_hint_check hints;
    realtime       commit_checked;
    bit            commit_near;
    realtime       commit_quiet;

    function new(input epm_pool_model model, input epm_backdoor backdoor, input int ports,
                 input bit direct);
      this.model    = model;
      this.backdoor = backdoor;
      this.ports    = ports;
      this.direct   = direct;
      outstanding   = 0;
      trace         = $test$plusargs("sb_trace");
      hints         = new(model);
      commit_checked = 0.0;
      commit_near    = 1'b0;
      commit_quiet   = -1.0e9;
      clear_statistics();
    endfunction

    function void clear_statistics();
      sent_count      = 0;
      answered        = 0;
      reads_checked   = 0;
      writes_checked  = 0;
      abandoned_count = 0;
      poison_seen     = 0;
      last_response   = 0.0;
      foreach (status_count[index]) status_count[index] = 0;
      commit_caught   = 0;
      uncredited_sent = 0;
      foreach (host_answered[host]) host_answered[host] = 0;
      foreach (hint_count[host, hint]) hint_count[host][hint] = 0;
      lat_samples.delete();
      for (int cls = 0; cls < 2; cls++) begin
        read_latency_sum[cls]   = 0.0;
        read_latency_max[cls]   = 0.0;
        read_latency_count[cls] = 0;
      end
    endfunction

    // ========================================================================
    // Requests
    // ========================================================================

    function void sent(input int port, input int lane, input epm_host_req req);
      epm_pending item;
      bit         ok;
      bit         refused;
      item        = new();
      item.req    = req;
      item.host   = direct ? port : int'(req.host);
      item.stream = stream_of(item.host, lane, req.cls);
      item.decode = model.decode(item.host, req.opcode, req.cls, req.addr);
      if (trace) begin
        epm_log::info($sformatf("sent %s%s", req.text(),
                                req.opcode == OPC_WRITE ? $sformatf(" data %0h", req.data) : ""));
      end
      if (req.no_credit) begin
        if (req.tag >= 0 && req.tag < TAGS) uncredited[item.host][req.tag]++;
        uncredited_sent++;
        return;
      end
      sent_count++;
      outstanding++;

      // Checks 1 to 4
      if (item.decode.malformed || inflight[item.host][req.tag] != null) begin
        malformed[item.host][req.tag].push_back(item);
        hints.sent(item.host, req.cls, 1'b0, 1'b0, 0, req.sent);
        return;
      end

      // Checks 5 to 7
      inflight[item.host][req.tag] = item;
      item.decode_error = !item.decode.hit || item.decode.past_end;
      hints.sent(item.host, req.cls, !item.decode_error, req.opcode == OPC_READ,
                 int'(item.decode.extent), req.sent);
      if (item.decode_error) return;
      // A write that may still be refused, or that may reach an extent
      // being added while it is on its way, is recorded as optional.
      model.access_window(int'(item.decode.extent), item.host, req.sent, req.sent, ok, refused);
      if (req.opcode == OPC_WRITE) begin
        item.write = model.write_sent(item.decode.dline, req.data, req.sent, item.stream,
                                      refused || !ok);
      end else begin
        model.read_sent(item.decode.dline, req.sent);
        item.read_open = 1'b1;
      end
    endfunction

    // ========================================================================
    // Responses
    // ========================================================================

    function void response(input int port, input int lane, input epm_rsp_msg_t rsp,
                           input realtime now);
      epm_pending item;
      int         host;
      string      what;
      answered++;
      last_response = now;
      if (trace) begin
        epm_log::info($sformatf("response port %0d lane %0d host %0d tag %0d %s%s", port, lane,
                                rsp.host, rsp.tag, rsp.status.name(),
                                rsp.opcode == OPC_READ ? $sformatf(" data %0h", rsp.data) : ""));
      end
      if ($isunknown(rsp)) begin
        epm_log::error($sformatf("port %0d response has unknown bits: %p", port, rsp));
        return;
      end
      status_count[rsp.status]++;
      host = int'(rsp.host);
      if (direct && host != port) begin
        epm_log::error($sformatf("port %0d response carries host %0d", port, host));
        host = port;
      end
      host_answered[host]++;
      hint_count[host][rsp.hint]++;

      // Malformed answers are matched first, since their tag may be in flight
      if (malformed[host][rsp.tag].size() != 0 &&
          (rsp.status == STS_MALFORMED || inflight[host][rsp.tag] == null)) begin
        item = malformed[host][rsp.tag].pop_front();
        outstanding--;
        item.req.answered   = now;
        item.req.rsp_status = rsp.status;
        item.req.rsp_data   = rsp.data;
        item.req.rsp_hint   = int'(rsp.hint);
        hints.response(host, int'(rsp.hint), item.req.sent, now);
        what = $sformatf("%s (malformed)", item.req.text());
        if (item.req.lane != lane) begin
          epm_log::error($sformatf("%s: response on lane %0d", what, lane));
        end
        if (rsp.opcode != item.req.opcode) begin
          epm_log::error($sformatf("%s: response opcode %0d", what, rsp.opcode));
        end
        if (check_choices(item, rsp, now, what)) return;
        if (rsp.status != STS_MALFORMED) begin
          epm_log::error($sformatf("%s: status %s, expected MALFORMED", what, rsp.status.name()));
        end
        if (rsp.data != '0 || rsp.poison) epm_log::error({what, ": error response with data"});
        return;
      end

      item = inflight[host][rsp.tag];
      if (item == null) begin
        epm_log::error($sformatf("port %0d response %s for host %0d tag %0d, which is not in flight%s",
                                 port, rsp.status.name(), host, rsp.tag,
                                 uncredited[host][rsp.tag] != 0 ?
                                 " (a message without a credit was sent with that tag)" : ""));
        return;
      end
      inflight[host][rsp.tag] = null;
      answered_at[host][rsp.tag] = now;
      hints.response(host, int'(rsp.hint), item.req.sent, now);
      if (!item.decode_error && item.req.opcode == OPC_READ) hints.read_answered(now);
      item.req.answered   = now;
      item.req.rsp_status = rsp.status;
      item.req.rsp_data   = rsp.data;
      item.req.rsp_hint   = int'(rsp.hint);
      outstanding--;
      what = item.req.text();
      if (item.req.lane != lane) begin
        epm_log::error($sformatf("%s: response on lane %0d", what, lane));
      end
      if (rsp.opcode != item.req.opcode) begin
        epm_log::error($sformatf("%s: response opcode %0d", what, rsp.opcode));
      end
      if (check_choices(item, rsp, now, what)) return;
      check_outcome(item, rsp, now, what);
    endfunction

    local function void check_outcome(input epm_pending item, input epm_rsp_msg_t rsp,
                                      input realtime now, input string what);
      bit        ok;
      bit        refused;
      epm_line_t values[$];
      bit        legal;
      int        cls;

      // Status
      ok      = 1'b0;
      refused = 1'b1;
      if (!item.decode_error) begin
        model.access_window(int'(item.decode.extent), item.host, item.req.sent, now, ok, refused);
      end
      if (!((rsp.status == STS_OK && ok) || (rsp.status == STS_ACCESS && refused))) begin
        epm_log::error($sformatf("%s: status %s, expected %s%s%s", what, rsp.status.name(),
                                 ok ? "OK" : "", ok && refused ? " or " : "",
                                 refused ? "ACCESS" : ""));
      end

      // Write
      if (item.req.opcode == OPC_WRITE) begin
        writes_checked++;
        if (rsp.data != '0 || rsp.poison) epm_log::error({what, ": write response with data"});
        if (item.write != null) begin
          if (rsp.status == STS_OK) model.write_done(item.decode.dline, item.write, now);
          else model.write_cancel(item.decode.dline, item.write);
        end
        return;
      end

      // Read
      reads_checked++;
      if (item.read_open) model.read_finished(item.decode.dline, item.req.sent);
      if (rsp.status != STS_OK || !ok) begin
        if (rsp.data != '0 || rsp.poison) epm_log::error({what, ": error response with data"});
        return;
      end
      cls = int'(item.req.cls);
      read_latency_sum[cls] += now - item.req.sent;
      read_latency_count[cls]++;
      if (now - item.req.sent > read_latency_max[cls]) read_latency_max[cls] = now - item.req.sent;
      if (keep_samples) lat_samples.push_back('{item.host, item.req.lane, item.req.sent, now});
      if (poisoned.exists(item.decode.dline)) begin
        if (!rsp.poison) epm_log::error({what, ": uncorrectable line returned without poison"});
        else poison_seen++;
        return;
      end
      if (rsp.poison) begin
        epm_log::error({what, ": poisoned response for ", dline_text(item.decode.dline)});
        return;
      end
      model.legal_values(item.decode.dline, item.req.sent, now, item.stream, values);
      legal = 1'b0;
      foreach (values[index]) if (values[index] == rsp.data) legal = 1'b1;
      if (!legal) begin
        epm_log::error($sformatf("%s: read data not legal for %s (%0d legal values)%s", what,
                                 dline_text(item.decode.dline), values.size(),
                                 describe_data(rsp.data, values)));
      end
    endfunction

    static function string describe_data(input epm_line_t seen, input epm_line_t values[$]);
      string text;
      text = $sformatf("\n    seen     %0h", seen);
      foreach (values[index]) text = {text, $sformatf("\n    legal %0d  %0h", index, values[index])};
      return text;
    endfunction

    // ========================================================================
    // Port resets
    // ========================================================================

    // Every tag of the port is abandoned when o_port_ready falls
    function void abandon(input int port, input realtime now);
      int reads;
      for (int host = 0; host < MAX_HOSTS; host++) begin
        if (direct && host != port) continue;
        reads = 0;
        foreach (inflight[host][tag]) begin
          if (inflight[host][tag] != null && !inflight[host][tag].decode_error &&
              inflight[host][tag].req.opcode == OPC_READ) begin
            reads++;
          end
        end
        hints.port_down(host, reads);
        for (int tag = 0; tag < TAGS; tag++) begin
          if (inflight[host][tag] != null) begin
            if (inflight[host][tag].write != null) begin
              model.write_abandon(inflight[host][tag].write);
              abandoned[port].push_back(inflight[host][tag]);
            end
            if (inflight[host][tag].read_open) begin
              model.read_finished(inflight[host][tag].decode.dline, inflight[host][tag].req.sent);
            end
            inflight[host][tag] = null;
            abandoned_count++;
            outstanding--;
          end
          abandoned_count += malformed[host][tag].size();
          outstanding -= malformed[host][tag].size();
          malformed[host][tag].delete();
        end
      end
    endfunction

    // Abandoned writes have landed or been dropped once the port is back
    function void ready(input int port, input realtime now);
      foreach (abandoned[port][index]) model.write_settle(abandoned[port][index].write, now);
      abandoned[port].delete();
    endfunction

    // Core reset: the image starts again from the next extent commands
    function void core_reset(input realtime now);
      foreach (abandoned[port]) abandoned[port].delete();
      model.core_reset(now);
    endfunction

    // ========================================================================
    // Image checks
    // ========================================================================

    function void add_sentinel(input epm_dline_t dline, input epm_random random,
                               input string what);
      epm_sentinel sentinel;
      sentinel      = new();
      sentinel.sc   = int'(dline_sc(dline));
      sentinel.dram = dline_dram(dline);
      sentinel.what = $sformatf("%s %s", what, dline_text(dline));
      for (int beat = 0; beat < BURST_BEATS; beat++) sentinel.burst[beat] = random.beat();
      backdoor.poke(sentinel.sc, sentinel.dram, sentinel.burst);
      sentinels.push_back(sentinel);
    endfunction

    function int check_sentinels();
      int changed = 0;
      foreach (sentinels[index]) begin
        if (backdoor.peek(sentinels[index].sc, sentinels[index].dram) != sentinels[index].burst) begin
          epm_log::error({"foreign line changed: ", sentinels[index].what});
          changed++;
        end
      end
      return changed;
    endfunction

    // Data bits of every line whose final host write is decided. Lines that
    // only ever held the clear are left out, since the background clear may
    // not have reached them. Returns the number of lines that differ, each
    // reported as an error when report is set.
    function int check_image(input realtime now, output int compared, output int skipped,
                             input bit report = 1'b1);
      epm_dline_t keys[$];
      epm_line_t  value;
      epm_line_t  stored;
      int         differ;
      compared = 0;
      skipped  = 0;
      differ   = 0;
      model.written_lines(keys);
      foreach (keys[index]) begin
        if (poisoned.exists(keys[index]) || corrupted.exists(keys[index])) continue;
        if (!model.host_written(keys[index])) continue;
        if (!model.settled_value(keys[index], now, value)) begin
          skipped++;
          continue;
        end
        stored = burst_data(backdoor.peek(int'(dline_sc(keys[index])), dline_dram(keys[index])));
        compared++;
        if (stored != value) begin
          differ++;
          if (report) begin
            epm_log::error($sformatf("DRAM image of %s differs from the model%s",
                                     dline_text(keys[index]), describe_data(stored, '{value})));
          end
        end
      end
      return differ;
    endfunction

    // ========================================================================
    // Requests that a shadow commit may have caught
    // ========================================================================

    static function bit same_decode(input epm_decode_t first, input epm_decode_t second);
      return first.malformed == second.malformed && first.hit == second.hit &&
          first.past_end == second.past_end && first.extent == second.extent &&
          first.dline == second.dline;
    endfunction

    // Whether the response fits one decode wholly
    local function bit choice_fits(input epm_pending item, input epm_decode_t choice,
                                   input epm_rsp_msg_t rsp, input realtime now);
      bit        ok;
      bit        refused;
      epm_line_t values[$];
      bit        empty;
      empty = rsp.data == '0 && !rsp.poison;
      if (choice.malformed) return rsp.status == STS_MALFORMED && empty;
      if (!choice.hit || choice.past_end) return rsp.status == STS_ACCESS && empty;
      model.access_window(int'(choice.extent), item.host, item.req.sent, now, ok, refused);
      if (rsp.status == STS_ACCESS) return refused && empty;
      if (rsp.status != STS_OK || !ok) return 1'b0;
      if (item.req.opcode == OPC_WRITE) return empty;
      if (poisoned.exists(choice.dline)) return rsp.poison;
      if (rsp.poison) return 1'b0;
      model.legal_values(choice.dline, item.req.sent, now, item.stream, values);
      foreach (values[index]) if (values[index] == rsp.data) return 1'b1;
      return 1'b0;
    endfunction

    // A request live across a commit is checked against every decode it may
    // have had; returns 0 when there was only one, for the usual checks.
    local function bit check_choices(input epm_pending item, input epm_rsp_msg_t rsp,
                                     input realtime now, input string what);
      epm_decode_t choices[$];
      bit          differ;
      bit          fits;
      model.decode_choices(item.host, item.req.opcode, item.req.cls, item.req.addr, item.req.sent,
                           now, choices);
      differ = 1'b0;
      foreach (choices[index]) differ |= !same_decode(choices[index], item.decode);
      if (!differ) return 1'b0;
      commit_caught++;
      fits = 1'b0;
      foreach (choices[index]) fits |= choice_fits(item, choices[index], rsp, now);
      if (!fits) begin
        epm_log::error($sformatf("%s: %s response fits neither the old nor the new settings (%0d decodes)",
                                 what, rsp.status.name(), choices.size()));
      end
      if (item.read_open) model.read_finished(item.decode.dline, item.req.sent);
      if (item.req.opcode == OPC_WRITE) begin
        writes_checked++;
        // Where the write went is unknown, so it stays optional and never
        // hides older data.
        if (item.write != null && rsp.status != STS_OK) begin
          model.write_cancel(item.decode.dline, item.write);
        end else if (item.write != null) begin
          model.write_abandon(item.write);
        end
      end else begin
        reads_checked++;
      end
      return 1'b1;
    endfunction

    // Whether a request sent at or before a time is still in flight
    function bit in_flight_since(input realtime at);
      foreach (inflight[host, tag]) begin
        if (inflight[host][tag] != null && inflight[host][tag].req.sent <= at) return 1'b1;
        foreach (malformed[host][tag][index]) begin
          if (malformed[host][tag][index].req.sent <= at) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Once a core cycle; requests in flight across a commit may have left
    // the pool for an error response, so the lower bounds wait for them.
    function void tick(input realtime now);
      hints.sync_commit();
      if (hints.commit_end != commit_checked) begin
        commit_checked = hints.commit_end;
        commit_near    = 1'b1;
      end
      if (commit_near) begin
        commit_near = in_flight_since(commit_checked);
        if (!commit_near) commit_quiet = now;
      end
      hints.tick(now, commit_near || now - commit_quiet < 2 * HINT_LAG_CYCLES * CORE_PERIOD_PS);
    endfunction

    function void in_flight_report();
      for (int host = 0; host < MAX_HOSTS; host++) begin
        for (int tag = 0; tag < TAGS; tag++) begin
          if (inflight[host][tag] != null) begin
            epm_log::info($sformatf("  in flight: %s sent at %0t", inflight[host][tag].req.text(),
                                    inflight[host][tag].req.sent));
          end
          foreach (malformed[host][tag][index]) begin
            epm_log::info($sformatf("  in flight: %s (malformed) sent at %0t",
                                    malformed[host][tag][index].req.text(),
                                    malformed[host][tag][index].req.sent));
          end
        end
      end
    endfunction
  endclass

endpackage
