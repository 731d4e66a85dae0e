// ============================================================================
// epm_pool_model_pkg.sv  Transaction-level reference model of the pool
// ============================================================================

package epm_pool_model_pkg;

  import epm_pkg::*;
  import epm_tb_pkg::*;

  // ==========================================================================
  // Records
  // ==========================================================================

  // Stream: requests admitted in arrival order (one host, class and lane)
  localparam int STREAM_CLEAR = -1;
  localparam int STREAM_NONE  = -2;

  // Time from the start of an extent command's APB write to its effect
  localparam realtime COMMAND_MARGIN_PS = 16 * CORE_PERIOD_PS;

  function automatic int stream_of(input int host, input int lane, input epm_class_e cls);
    return (host * LANES_MAX + lane) * 2 + int'(cls);
  endfunction

  function automatic int stream_host(input int stream);
    return stream < 0 ? -1 : stream / (2 * LANES_MAX);
  endfunction

  class epm_write_rec;
    epm_line_t data;
    realtime   sent;
    realtime   done;
    int        stream;
    // A clear belongs to the new owner, and its requests sent after the
    // previous ownership ended come after it.
    int        owner;
    realtime   barrier;
    // An abandoned write may or may not have landed, and a write that may
    // still get ACCESS may not land either. Neither can hide older data.
    bit        optional;
    bit        is_clear;
    // Completed after its host lost and regained the extent, so it may have
    // waited in the pool and been admitted under the later ownership
    bit        late;
  endclass

  class epm_line_state;
    epm_write_rec writes[$];
    realtime      reads_sent[$];
  endclass

  // Extent ownership from some time in [from_lo, from_hi] onwards
  class epm_ext_epoch;
    realtime from_lo;
    realtime from_hi;
    int      owner;
  endclass

  // Committed decode settings, live at some time in [live_from, live_to]
  class epm_config_rec;
    realtime    live_from;
    realtime    live_to;
    epm_range_t ranges    [MAX_HOSTS][RANGES];
    bit         lat_enable[MAX_HOSTS];
  endclass

  // Outcome of the static checks of one request
  typedef struct {
    bit             malformed;
    bit             hit;
    int             range;
    bit             past_end;
    epm_extent_id_t extent;
    epm_dline_t     dline;
  } epm_decode_t;

  // ==========================================================================
  // Model
  // ==========================================================================

  class epm_pool_model;

    // ---- Configuration, as applied by commit ----
    epm_range_t     ranges    [MAX_HOSTS][RANGES];
    bit             lat_enable[MAX_HOSTS];
    int             token_rate[MAX_HOSTS];
    int             token_depth[MAX_HOSTS];
    bit             cap_mode  [MAX_HOSTS];
    int             host_count;
    int             build_hosts;

    // ---- Extents ----
    epm_ext_state_e ext_state [EXTENTS];
    int             ext_owner [EXTENTS];
    bit             ext_dirty [EXTENTS];
    epm_ext_epoch   ext_epochs[EXTENTS][$];
    epm_write_rec   ext_clear [EXTENTS];

    // Extent command in progress
    bit             cmd_busy;
    epm_extcmd_t    cmd;
    epm_extres_e    cmd_result;
    realtime        cmd_sent;
    realtime        cmd_barrier;

    // ---- Memory image ----
    epm_line_state  lines     [epm_dline_t];

    // ---- Settings replaced by commits, and when the live ones began ----
    epm_config_rec  configs   [$];
    realtime        config_from;

    function new(input int hosts = DIRECT_PORTS);
      build_hosts = hosts;
      core_reset(0.0);
    endfunction

    // ========================================================================
    // Resets and configuration
    // ========================================================================

    // Every extent Free and dirty, registers at reset values, image forgotten
    function void core_reset(input realtime now);
      epm_ext_epoch epoch;
      host_count = build_hosts;
      for (int host = 0; host < MAX_HOSTS; host++) begin
        lat_enable[host]  = 1'b0;
        token_rate[host]  = 256;
        token_depth[host] = 64;
        cap_mode[host]    = 1'b0;
        for (int range = 0; range < RANGES; range++) ranges[host][range] = '0;
      end
      for (int extent = 0; extent < EXTENTS; extent++) begin
        ext_state[extent] = EXT_FREE;
        ext_owner[extent] = -1;
        ext_dirty[extent] = 1'b1;
        ext_clear[extent] = null;
        ext_epochs[extent].delete();
        epoch         = new();
        epoch.from_lo = now;
        epoch.from_hi = now;
        epoch.owner   = -1;
        ext_epochs[extent].push_back(epoch);
      end
      lines.delete();
      cmd_busy    = 1'b0;
      configs.delete();
      config_from = now;
    endfunction

    function void set_range(input int host, input int range, input epm_range_t value);
      ranges[host][range] = value;
    endfunction

    function void set_lat_enable(input int host, input bit enable);
      lat_enable[host] = enable;
    endfunction

    function void set_tokens(input int host, input int rate, input int depth, input bit cap);
      token_rate[host]  = rate;
      token_depth[host] = depth;
      cap_mode[host]    = cap;
    endfunction

    // ========================================================================
    // Extent commands
    // ========================================================================

    function int clearing_slots(input int except);
      int count = 0;
      for (int extent = 0; extent < EXTENTS; extent++) begin
        if (ext_state[extent] == EXT_CLEARING && extent != except) count++;
      end
      return count;
    endfunction

    // Written to EXT_CMD at time now; returns the expected result
    function epm_extres_e command_start(input epm_extcmd_t command, input realtime now);
      int extent;
      extent     = int'(command.extent);
      cmd        = command;
      cmd_sent   = now;
      cmd_busy   = 1'b1;
      cmd_result = EXTRES_INVALID;
      case (command.op)
        EXTCMD_ADD: begin
          if (ext_state[extent] != EXT_FREE) cmd_result = EXTRES_INVALID;
          else if ((command.clear || ext_dirty[extent]) && clearing_slots(-1) >= CLEAR_SLOTS)
            cmd_result = EXTRES_BUSY;
          else cmd_result = EXTRES_OK;
        end
        EXTCMD_RELEASE: begin
          if ((ext_state[extent] == EXT_ACTIVE || ext_state[extent] == EXT_CLEARING) &&
              ext_owner[extent] == int'(command.host))
            cmd_result = EXTRES_OK;
        end
        EXTCMD_REASSIGN: begin
          if (ext_state[extent] == EXT_ACTIVE || ext_state[extent] == EXT_CLEARING) begin
            if (clearing_slots(extent) >= CLEAR_SLOTS) cmd_result = EXTRES_BUSY;
            else cmd_result = EXTRES_OK;
          end
        end
        default: cmd_result = EXTRES_INVALID;
      endcase
      // The new owner had no access since the end of the last epoch
      cmd_barrier = (command.op == EXTCMD_ADD) ? ext_epochs[extent][$].from_hi : now;
      if (cmd_result == EXTRES_OK) begin
        case (command.op)
          EXTCMD_ADD:      open_epoch(extent, int'(command.host), now);
          EXTCMD_RELEASE:  open_epoch(extent, -1, now);
          EXTCMD_REASSIGN: open_epoch(extent, int'(command.host), now);
          default:         ;
        endcase
      end
      return cmd_result;
    endfunction

    // Status read back with BUSY 0 at time now
    function void command_end(input realtime now);
      int          extent;
      logic        clearing;
      if (!cmd_busy) return;
      cmd_busy = 1'b0;
      extent   = int'(cmd.extent);
      if (cmd_result != EXTRES_OK) return;
      ext_epochs[extent][$].from_hi = now;
      case (cmd.op)
        EXTCMD_ADD: begin
          clearing          = cmd.clear || ext_dirty[extent];
          ext_state[extent] = clearing ? EXT_CLEARING : EXT_ACTIVE;
          ext_owner[extent] = int'(cmd.host);
          if (clearing) add_clear(extent);
        end
        EXTCMD_RELEASE: begin
          ext_state[extent] = EXT_FREE;
          ext_owner[extent] = -1;
          ext_dirty[extent] = 1'b1;
        end
        EXTCMD_REASSIGN: begin
          ext_state[extent] = EXT_CLEARING;
          ext_owner[extent] = int'(cmd.host);
          add_clear(extent);
        end
        default: ;
      endcase
    endfunction

    function void open_epoch(input int extent, input int owner, input realtime now);
      epm_ext_epoch epoch;
      epoch         = new();
      epoch.from_lo = now;
      epoch.from_hi = NEVER;
      epoch.owner   = owner;
      ext_epochs[extent].push_back(epoch);
    endfunction

    // A clear is a zero write to every line of the extent, ordered after
    // every request sent before the command and before every request sent
    // after it.
    function void add_clear(input int extent);
      epm_write_rec clear;
      clear          = new();
      clear.data     = '0;
      clear.sent     = cmd_sent;
      clear.done     = cmd_sent;
      clear.stream   = STREAM_CLEAR;
      clear.owner    = int'(cmd.host);
      clear.barrier  = cmd_barrier;
      clear.optional = 1'b0;
      clear.is_clear = 1'b1;
      ext_clear[extent] = clear;
      foreach (lines[key]) begin
        if (dline_extent(key) == epm_extent_id_t'(extent)) lines[key].writes.push_back(clear);
      end
    endfunction

    // ========================================================================
    // Decode
    // ========================================================================

    // Static checks 1 to 6 of a message; tag and extent state are judged by
    // the scoreboard and by access_window
    function epm_decode_t decode(input int host, input logic [OPC_W-1:0] opcode,
                                 input epm_class_e cls, input epm_haddr_t addr,
                                 input epm_config_rec settings = null);
      epm_decode_t            result;
      logic [HOST_EXT_W-1:0]  unit;
      logic [HOST_EXT_W:0]    offset;
      logic [EXT_COUNT_W+1:0] index;
      epm_range_t             range;
      result = '{malformed: 1'b0, hit: 1'b0, range: -1, past_end: 1'b0, extent: '0, dline: '0};
      if (opcode != OPC_READ && opcode != OPC_WRITE) result.malformed = 1'b1;
      if (cls == CLASS_LAT && !(settings != null ? settings.lat_enable[host] : lat_enable[host]))
        result.malformed = 1'b1;
      if (host >= host_count) result.malformed = 1'b1;
      unit = haddr_unit(addr);
      for (int number = 0; number < RANGES && !result.hit; number++) begin
        range  = settings != null ? settings.ranges[host][number] : ranges[host][number];
        offset = {1'b0, unit} - {1'b0, range.base};
        if (range.valid && unit >= range.base && offset < (HOST_EXT_W + 1)'(range.count)) begin
          result.hit   = 1'b1;
          result.range = number;
          index        = (EXT_COUNT_W + 2)'(range.extent) + (EXT_COUNT_W + 2)'(offset);
          if (index > (EXT_COUNT_W + 2)'(EXTENTS - 1)) result.past_end = 1'b1;
          result.extent = EXTENT_W'(index);
        end
      end
      result.dline = dline_make(result.extent, addr);
      return result;
    endfunction

    // Whether host could be granted (ok) or refused (refused) an access to
    // extent at some time in [first, last]
    function void access_window(input int extent, input int host, input realtime first,
                                input realtime last, output bit ok, output bit refused);
      epm_ext_epoch epoch;
      realtime      ending;
      ok      = 1'b0;
      refused = 1'b0;
      for (int number = 0; number < ext_epochs[extent].size(); number++) begin
        epoch = ext_epochs[extent][number];
        ending = (number + 1 < ext_epochs[extent].size()) ?
            ext_epochs[extent][number+1].from_hi : NEVER;
        if (epoch.from_lo <= last && ending >= first) begin
          if (epoch.owner == host && !sent_after_release(extent, number, first)) ok = 1'b1;
          else refused = 1'b1;
        end
        // A Reassign to the current owner drains the extent like any other,
        // so a request that meets the command may get ACCESS
        if (number > 0 && epoch.owner == host && ext_epochs[extent][number-1].owner == host &&
            epoch.from_lo <= last && epoch.from_hi >= first) begin
          refused = 1'b1;
        end
      end
    endfunction

    // The extent is Draining from the Release or Reassign that follows an
    // owned epoch, so a request of the old owner sent once that command has
    // been written fails step 7. The margin covers the APB write, which the
    // epoch start precedes.
    function bit sent_after_release(input int extent, input int number, input realtime sent);
      epm_ext_epoch next;
      if (number + 1 >= ext_epochs[extent].size()) return 1'b0;
      next = ext_epochs[extent][number+1];
      if (ext_epochs[extent][number].owner < 0 || next.owner == ext_epochs[extent][number].owner)
        return 1'b0;
      return sent > next.from_lo + COMMAND_MARGIN_PS;
    endfunction

    // ========================================================================
    // Memory image
    // ========================================================================

    function epm_line_state line_state(input epm_dline_t dline);
      epm_line_state state;
      epm_extent_id_t extent;
      if (lines.exists(dline)) return lines[dline];
      state  = new();
      extent = dline_extent(dline);
      if (ext_clear[extent] != null) state.writes.push_back(ext_clear[extent]);
      lines[dline] = state;
      return state;
    endfunction

    function epm_write_rec write_sent(input epm_dline_t dline, input epm_line_t data,
                                      input realtime now, input int stream, input bit optional);
      epm_write_rec  write;
      epm_line_state state;
      state          = line_state(dline);
      write          = new();
      write.data     = data;
      write.sent     = now;
      write.done     = NEVER;
      write.stream   = stream;
      write.owner    = stream_host(stream);
      write.barrier  = 0.0;
      write.optional = optional;
      write.is_clear = 1'b0;
      state.writes.push_back(write);
      return write;
    endfunction

    function void write_done(input epm_dline_t dline, input epm_write_rec write,
                             input realtime now);
      int extent;
      write.done     = now;
      write.optional = 1'b0;
      extent         = int'(dline_extent(dline));
      for (int number = 1; number < ext_epochs[extent].size(); number++) begin
        if (ext_epochs[extent][number].owner == write.owner &&
            ext_epochs[extent][number-1].owner != write.owner &&
            ext_epochs[extent][number].from_lo > write.sent &&
            ext_epochs[extent][number].from_lo < now) begin
          write.late = 1'b1;
        end
      end
      prune(dline, now);
    endfunction

    // Response said the write never happened
    function void write_cancel(input epm_dline_t dline, input epm_write_rec write);
      epm_line_state state;
      state = line_state(dline);
      foreach (state.writes[index]) begin
        if (state.writes[index] == write) begin
          state.writes.delete(index);
          return;
        end
      end
    endfunction

    // Port reset: the write may land at any time before the port is ready
    // again, or not at all
    function void write_abandon(input epm_write_rec write);
      write.optional = 1'b1;
      write.done     = NEVER;
    endfunction

    function void write_settle(input epm_write_rec write, input realtime now);
      write.done = now;
    endfunction

    function void read_sent(input epm_dline_t dline, input realtime now);
      epm_line_state state;
      state = line_state(dline);
      prune(dline, now);
      state.reads_sent.push_back(now);
    endfunction

    function void read_finished(input epm_dline_t dline, input realtime sent);
      epm_line_state state;
      state = line_state(dline);
      foreach (state.reads_sent[index]) begin
        if (state.reads_sent[index] == sent) begin
          state.reads_sent.delete(index);
          return;
        end
      end
    endfunction

    // ---- Ordering relations ----
    // A request of a clear's owner sent after the previous ownership ended
    // comes after the clear. A request of another host that succeeds comes
    // after it only if sent after the command, from a later ownership.
    static function bit after_clear(input epm_write_rec clear, input int host,
                                    input realtime sent);
      if (host == clear.owner) return sent > clear.barrier;
      return sent > clear.sent;
    endfunction

    // Admitted before a request sent at sent on stream
    static function bit ordered_before(input epm_write_rec write, input realtime sent,
                                       input int stream);
      if (write.optional) return 1'b0;
      if (write.is_clear) return stream == STREAM_NONE || after_clear(write, stream_host(stream), sent);
      if (write.done < sent) return 1'b1;
      return write.stream >= 0 && write.stream == stream && write.sent < sent;
    endfunction

    // later is admitted after earlier in every legal execution
    static function bit ordered_after(input epm_write_rec later, input epm_write_rec earlier);
      if (later.optional) return 1'b0;
      if (later.is_clear && earlier.is_clear) return later.sent > earlier.sent;
      if (later.is_clear && pooled_across(later, earlier.owner, earlier.done)) return 1'b0;
      if (later.is_clear && earlier.late && later.sent < earlier.done) return 1'b0;
      if (later.is_clear) return !after_clear(later, earlier.owner, earlier.sent);
      if (earlier.is_clear) return after_clear(earlier, later.owner, later.sent);
      if (later.sent > earlier.done) return 1'b1;
      return later.stream >= 0 && later.stream == earlier.stream && later.sent > earlier.sent;
    endfunction

    // Could be admitted before a read sent at sent and answered at answered
    // A request of the clear's owner that waits in the pool through a
    // release may be admitted under the owner's next ownership, after the
    // clear has begun.
    static function bit pooled_across(input epm_write_rec clear, input int host,
                                      input realtime answered);
      return host == clear.owner && answered > clear.sent;
    endfunction

    static function bit maybe_before(input epm_write_rec write, input realtime sent,
                                     input realtime answered, input int stream);
      if (write.is_clear && pooled_across(write, stream_host(stream), answered)) return 1'b1;
      if (write.is_clear) return ordered_before(write, sent, stream);
      if (write.sent >= answered) return 1'b0;
      return !(write.stream >= 0 && write.stream == stream && write.sent > sent);
    endfunction

    // Writes whose data a read may legally return
    function void legal_writes(input epm_dline_t dline, input realtime sent,
                               input realtime answered, input int stream,
                               ref epm_write_rec found[$]);
      epm_line_state state;
      bit            hidden;
      found.delete();
      state = line_state(dline);
      foreach (state.writes[index]) begin
        if (maybe_before(state.writes[index], sent, answered, stream)) begin
          hidden = 1'b0;
          foreach (state.writes[other]) begin
            if (other != index && ordered_after(state.writes[other], state.writes[index]) &&
                ordered_before(state.writes[other], sent, stream)) begin
              hidden = 1'b1;
            end
          end
          if (!hidden) found.push_back(state.writes[index]);
        end
      end
    endfunction

    function void legal_values(input epm_dline_t dline, input realtime sent,
                               input realtime answered, input int stream,
                               ref epm_line_t values[$]);
      epm_write_rec found[$];
      legal_writes(dline, sent, answered, stream, found);
      values.delete();
      foreach (found[index]) values.push_back(found[index].data);
    endfunction

    // Drop writes that no read in flight or to come can still see
    function void prune(input epm_dline_t dline, input realtime now);
      epm_line_state state;
      realtime       oldest;
      bit            hidden;
      state  = line_state(dline);
      oldest = now;
      foreach (state.reads_sent[index]) begin
        if (state.reads_sent[index] < oldest) oldest = state.reads_sent[index];
      end
      for (int index = state.writes.size() - 1; index >= 0; index--) begin
        hidden = 1'b0;
        foreach (state.writes[other]) begin
          // A clear hides nothing from a read sent before its command
          if (state.writes[other].is_clear && oldest <= state.writes[other].sent) continue;
          if (other != index && ordered_after(state.writes[other], state.writes[index]) &&
              ordered_before(state.writes[other], oldest, STREAM_NONE)) begin
            hidden = 1'b1;
          end
        end
        if (hidden) state.writes.delete(index);
      end
    endfunction

    // Host data the line must hold once traffic has stopped; 0 when that is
    // not exactly one host write
    function bit settled_value(input epm_dline_t dline, input realtime now,
                               output epm_line_t value);
      epm_write_rec found[$];
      value = '0;
      if (!lines.exists(dline)) return 1'b0;
      foreach (lines[dline].writes[index]) begin
        if (lines[dline].writes[index].done == NEVER) return 1'b0;
      end
      legal_writes(dline, now, now, STREAM_NONE, found);
      // A lone optional write may not have landed over data the model never saw
      if (found.size() != 1 || found[0].is_clear || found[0].optional) return 1'b0;
      value = found[0].data;
      return 1'b1;
    endfunction

    function bit host_written(input epm_dline_t dline);
      if (!lines.exists(dline)) return 1'b0;
      foreach (lines[dline].writes[index]) begin
        if (!lines[dline].writes[index].is_clear) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Lines the model knows, for the final image check
    function void written_lines(ref epm_dline_t keys[$]);
      keys.delete();
      foreach (lines[key]) keys.push_back(key);
    endfunction

    // ========================================================================
    // Shadow commit
    // ========================================================================

    // Called before the COMMIT write: the live settings are kept, since a
    // request in flight may still be decoded with them.
    function void commit_begin(input realtime now);
      epm_config_rec old;
      old       = new();
      old.live_from = config_from;
      old.live_to   = NEVER;
      old.ranges     = ranges;
      old.lat_enable = lat_enable;
      configs.push_back(old);
      config_from = now;
    endfunction

    // Called once the new settings are in the model, after the write
    function void commit_end(input realtime now);
      if (configs.size() != 0) configs[$].live_to = now;
    endfunction

    // Every decode a request live in [first, last] may have had, one per
    // setting that could have been applied in that window
    function void decode_choices(input int host, input logic [OPC_W-1:0] opcode,
                                 input epm_class_e cls, input epm_haddr_t addr,
                                 input realtime first, input realtime last,
                                 ref epm_decode_t choices[$]);
      choices.delete();
      foreach (configs[index]) begin
        if (configs[index].live_from <= last && configs[index].live_to >= first) begin
          choices.push_back(decode(host, opcode, cls, addr, configs[index]));
        end
      end
      if (config_from <= last) choices.push_back(decode(host, opcode, cls, addr));
    endfunction

  endclass

endpackage
