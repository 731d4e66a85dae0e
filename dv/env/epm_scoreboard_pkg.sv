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
    int            host_answered[MAX_HOSTS];
    int            hint_count   [MAX_HOSTS][4];
    bit            keep_samples;
    epm_lat_rec_t  lat_samples  [$];

    bit            trace;

    function new(input epm_pool_model model, input epm_backdoor backdoor, input int ports,
                 input bit direct);
      this.model    = model;
      this.backdoor = backdoor;
      this.ports    = ports;
      this.direct   = direct;
      outstanding   = 0;
      trace         = $test$plusargs("sb_trace");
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
      if (req.no_credit) return;
      sent_count++;
      outstanding++;

      // Checks 1 to 4
      if (item.decode.malformed || inflight[item.host][req.tag] != null) begin
        malformed[item.host][req.tag].push_back(item);
        return;
      end

      // Checks 5 to 7
      inflight[item.host][req.tag] = item;
      item.decode_error = !item.decode.hit || item.decode.past_end;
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
        epm_log::error($sformatf("port %0d response %s for host %0d tag %0d, which is not in flight",
                                 port, rsp.status.name(), host, rsp.tag));
        return;
      end
      inflight[host][rsp.tag] = null;
      answered_at[host][rsp.tag] = now;
      item.req.answered   = now;
      item.req.rsp_status = rsp.status;
      item.req.rsp_data   = rsp.data;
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
      for (int host = 0; host < MAX_HOSTS; host++) begin
        if (direct && host != port) continue;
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
    // not have reached them.
    function void check_image(input realtime now, output int compared, output int skipped);
      epm_dline_t keys[$];
      epm_line_t  value;
      epm_line_t  stored;
      compared = 0;
      skipped  = 0;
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
          epm_log::error($sformatf("DRAM image of %s differs from the model%s",
                                   dline_text(keys[index]), describe_data(stored, '{value})));
        end
      end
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
