// ============================================================================
// tb_epm_addr_decode.sv  Address decoder unit testbench
// ============================================================================

module tb_epm_addr_decode;
  import epm_pkg::*;
  import epm_tb_util_pkg::watchdog;

  localparam int CYCLES = 200000;
  localparam int RESET_AT = 60000;
  localparam int WATCHDOG = 10 * (CYCLES + 100);
  localparam int DIRECT_LANE = 2;
  localparam int SWITCHED_LANE = 1;
  localparam int BUILDS = 2;

  // Hosts that own most extents, so that ownership checks pass often
  localparam int OWNER_A = DIRECT_LANE;
  localparam int OWNER_B = 9;

  // ---- Clock and reset ----
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ---- Stimulus ----
  epm_host_ranges_t [  MAX_HOSTS-1:0] ranges;
  epm_extent_t      [    EXTENTS-1:0] extents;
  logic             [CLEAR_SLOTS-1:0] clear_active;
  epm_extent_id_t   [CLEAR_SLOTS-1:0] clear_extent;
  epm_clear_map_t   [CLEAR_SLOTS-1:0] clear_map;
  epm_ext_update_t                    update;
  logic                               msg_valid;
  epm_req_msg_t                       msg;
  epm_status_e                        chk_status;

  // ---- Both builds ----
  logic             [     BUILDS-1:0] req_valid;
  epm_dec_req_t     [     BUILDS-1:0] req;
  epm_line_t        [     BUILDS-1:0] req_data;
  epm_short_rsp_t   [     BUILDS-1:0] err;
  epm_err_report_t  [     BUILDS-1:0] report;

  epm_addr_decode #(
      .LANE    (DIRECT_LANE),
      .SWITCHED(1'b0)
  ) u_direct (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ranges      (ranges),
      .i_extents     (extents),
      .i_update      (update),
      .i_clear_active(clear_active),
      .i_clear_extent(clear_extent),
      .i_clear_map   (clear_map),
      .i_valid       (msg_valid),
      .i_msg         (msg),
      .i_chk_status  (chk_status),
      .o_req_valid   (req_valid[0]),
      .o_req         (req[0]),
      .o_req_data    (req_data[0]),
      .o_err         (err[0]),
      .o_err_report  (report[0])
  );

  epm_addr_decode #(
      .LANE    (SWITCHED_LANE),
      .SWITCHED(1'b1)
  ) u_switched (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ranges      (ranges),
      .i_extents     (extents),
      .i_update      (update),
      .i_clear_active(clear_active),
      .i_clear_extent(clear_extent),
      .i_clear_map   (clear_map),
      .i_valid       (msg_valid),
      .i_msg         (msg),
      .i_chk_status  (chk_status),
      .o_req_valid   (req_valid[1]),
      .o_req         (req[1]),
      .o_req_data    (req_data[1]),
      .o_err         (err[1]),
      .o_err_report  (report[1])
  );

  // ---- Reference mapping ----
  // Written from the address translation rules: range match on host byte
  // address bits 47:28, first valid hit wins, extent index past 511 is an
  // access error, then the device address fields and the bank hash. The
  // extent entry and the map bits are those of the stage 1 cycle, with the
  // table writes of that cycle applied.
  typedef struct {
    bit                   hit;
    bit                   past_end;
    int                   extent;
    int                   range;
    int                   hits;
    bit                   zero_count_seen;
    epm_extent_t          entry;
    bit [CLEAR_SLOTS-1:0] map;
    bit                   stale;
    bit                   entry_forwarded;
    bit                   map_forwarded;
  } stage1_t;

  typedef struct {
    logic [1:0] sc;
    int         row;
    int         col;
    int         bank;
    int         bg;
    int         rank;
    int         region;
  } dram_fields_t;

  // Device address map of the specification
  function automatic dram_fields_t spec_dram_map(logic [36:0] daddr);
    dram_fields_t f;
    f.sc     = daddr[9:8];
    f.col    = int'({daddr[16:13], daddr[7:6]});
    f.bg     = int'(daddr[12:10] ^ daddr[24:22]);
    f.bank   = int'(daddr[18:17] ^ daddr[21:20]);
    f.rank   = int'(daddr[19]);
    f.row    = int'(daddr[36:20]);
    f.region = int'(daddr[27:16]);
    return f;
  endfunction

  typedef struct {
    bit         present;
    bit         req;
    epm_host_t  host;
    logic [1:0] status;
    bit         report;
    bit         is_write;
    logic       cls;
    epm_tag_t   tag;
    logic [2:0] opcode;
    logic [1:0] sc;
    int         row;
    int         col;
    int         bank;
    int         bg;
    int         rank;
    int         extent;
    int         region;
    bit         uncleared;
    bit         stale;
    epm_haddr_t haddr;
    epm_line_t  data;
  } expect_t;

  function automatic stage1_t ref_stage1(epm_host_ranges_t host_ranges, epm_haddr_t line_addr);
    stage1_t        result;
    logic    [47:0] byte_addr;
    longint         unit;
    longint         base;
    longint         count;

    result       = '{default: 0};
    result.range = -1;
    byte_addr    = {line_addr, 6'b0};
    unit         = longint'(byte_addr[47:28]);
    for (int r = 0; r < RANGES; r++) begin
      base  = longint'(host_ranges[r].base);
      count = longint'(host_ranges[r].count);
      if (host_ranges[r].valid && (count == 0) && (unit == base)) begin
        result.zero_count_seen = 1'b1;
      end
      if (host_ranges[r].valid && (unit >= base) && (unit < base + count)) begin
        result.hits++;
        if (!result.hit) begin
          result.hit      = 1'b1;
          result.range    = r;
          result.extent   = int'(host_ranges[r].extent) + int'(unit - base);
          result.past_end = (result.extent > 511);
        end
      end
    end
    return result;
  endfunction

  // Coverage of the cases the test must reach, per build
  int unsigned seen_ok          [BUILDS];
  int unsigned seen_write       [BUILDS];
  int unsigned seen_miss        [BUILDS];
  int unsigned seen_past_end    [BUILDS];
  int unsigned seen_free        [BUILDS];
  int unsigned seen_draining    [BUILDS];
  int unsigned seen_other_owner [BUILDS];
  int unsigned seen_check_status[BUILDS];
  int unsigned seen_uncleared   [BUILDS];
  int unsigned seen_fwd_entry   [BUILDS];
  int unsigned seen_fwd_map     [BUILDS];
  int unsigned seen_stale       [BUILDS];
  int unsigned seen_clearing_ok [BUILDS];
  int unsigned seen_overlap     [BUILDS];
  int unsigned seen_zero_count  [BUILDS];
  int unsigned seen_reset_first [BUILDS];

  function automatic expect_t ref_stage2(int build, epm_req_msg_t m, stage1_t s1, epm_status_e chk);
    expect_t             e;
    logic         [36:0] daddr;
    logic         [47:0] byte_addr;
    epm_extent_t         entry;
    bit                  owned;
    dram_fields_t        fields;

    e          = '{default: 0};
    e.present  = 1'b1;
    e.host     = (build == 0) ? epm_host_t'(DIRECT_LANE) : m.host;
    e.tag      = m.tag;
    e.opcode   = m.opcode;
    e.cls      = m.cls;
    e.is_write = (m.opcode == 3'd2);
    e.haddr    = m.addr;
    e.data     = m.data;
    byte_addr  = {m.addr, 6'b0};

    if (s1.hits > 1) seen_overlap[build]++;
    if (s1.zero_count_seen) seen_zero_count[build]++;

    if (chk != STS_OK) begin
      e.status = chk;
      seen_check_status[build]++;
      return e;
    end

    e.status = STS_ACCESS;
    if (!s1.hit) begin
      e.report = 1'b1;
      seen_miss[build]++;
      return e;
    end
    if (s1.past_end) begin
      e.report = 1'b1;
      seen_past_end[build]++;
      return e;
    end

    entry = s1.entry;
    owned = (entry.state == EXT_ACTIVE) || (entry.state == EXT_CLEARING);
    if (!owned || (entry.owner != e.host)) begin
      e.report = 1'b1;
      if (entry.state == EXT_FREE) seen_free[build]++;
      else if (entry.state == EXT_DRAINING) seen_draining[build]++;
      else seen_other_owner[build]++;
      return e;
    end

    daddr    = {9'(s1.extent), byte_addr[27:6], 6'b0};
    fields   = spec_dram_map(daddr);
    e.req    = 1'b1;
    e.status = STS_OK;
    e.sc     = fields.sc;
    e.col    = fields.col;
    e.bank   = fields.bank;
    e.bg     = fields.bg;
    e.rank   = fields.rank;
    e.row    = fields.row;
    e.extent = int'(daddr[36:28]);
    e.region = fields.region;
    e.stale  = s1.stale;
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      if (clear_active[slot] && (int'(clear_extent[slot]) == e.extent) && !s1.map[slot]) begin
        e.uncleared = 1'b1;
      end
    end
    if (s1.entry_forwarded) seen_fwd_entry[build]++;
    if (s1.map_forwarded) seen_fwd_map[build]++;
    if (s1.stale) seen_stale[build]++;
    seen_ok[build]++;
    if (e.is_write) seen_write[build]++;
    if (e.uncleared) seen_uncleared[build]++;
    if (entry.state == EXT_CLEARING) seen_clearing_ok[build]++;
    return e;
  endfunction

  // ---- Output check ----
  int unsigned errors = 0;
  int unsigned checked = 0;

  task automatic fail(string what);
    errors++;
    $display("ERROR at %0t: %s", $time, what);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic check_build(int build, expect_t e);
    string name;
    name = (build == 0) ? "direct" : "switched";
    if (!e.present) begin
      if (req_valid[build] || err[build].valid || report[build].valid) begin
        fail($sformatf("%s: output without a message", name));
      end
      return;
    end
    checked++;
    if (e.req) begin
      if (!req_valid[build] || err[build].valid || report[build].valid) begin
        fail($sformatf(
             "%s: expected a request, got req %0b err %0b report %0b",
             name,
             req_valid[build],
             err[build].valid,
             report[build].valid
             ));
        return;
      end
      if (req[build].source != SRC_HOST || req[build].is_write != e.is_write ||
          req[build].cls != e.cls || req[build].lane != epm_lane_t'(build == 0 ? DIRECT_LANE : SWITCHED_LANE) ||
          req[build].host != e.host || req[build].tag != e.tag)
        fail($sformatf(
             "%s: request header differs (host %0d/%0d tag %0d/%0d)",
             name,
             req[build].host,
             e.host,
             req[build].tag,
             e.tag
             ));
      if (req[build].sc != e.sc || int'(req[build].dram.col) != e.col ||
          int'(req[build].dram.bank) != e.bank || int'(req[build].dram.bg) != e.bg ||
          int'(req[build].dram.rank) != e.rank || int'(req[build].dram.row) != e.row)
        fail($sformatf(
             "%s: DRAM fields differ: got sc %0d row %0h rank %0d bg %0d bank %0d col %0d, want sc %0d row %0h rank %0d bg %0d bank %0d col %0d",
             name,
             req[build].sc,
             req[build].dram.row,
             req[build].dram.rank,
             req[build].dram.bg,
             req[build].dram.bank,
             req[build].dram.col,
             e.sc,
             e.row,
             e.rank,
             e.bg,
             e.bank,
             e.col
             ));
      if (int'(req[build].extent) != e.extent || int'(req[build].region) != e.region)
        fail($sformatf(
             "%s: extent %0d/%0d or region %0d/%0d differs",
             name,
             req[build].extent,
             e.extent,
             req[build].region,
             e.region
             ));
      if (req[build].uncleared != e.uncleared)
        fail($sformatf("%s: uncleared %0b, want %0b", name, req[build].uncleared, e.uncleared));
      if (req[build].stale != e.stale)
        fail($sformatf("%s: stale %0b, want %0b", name, req[build].stale, e.stale));
      if (req_data[build] != e.data) fail($sformatf("%s: write data differs", name));
    end else begin
      if (req_valid[build] || !err[build].valid) begin
        fail($sformatf(
             "%s: expected an error (status %0d), got req %0b err %0b",
             name,
             e.status,
             req_valid[build],
             err[build].valid
             ));
        return;
      end
      if (err[build].status != e.status || err[build].host != e.host || err[build].tag != e.tag ||
          err[build].opcode != e.opcode ||
          err[build].lane != epm_lane_t'(build == 0 ? DIRECT_LANE : SWITCHED_LANE))
        fail($sformatf(
             "%s: error response differs: status %0d/%0d host %0d/%0d",
             name,
             err[build].status,
             e.status,
             err[build].host,
             e.host
             ));
      if (report[build].valid != e.report) begin
        fail($sformatf("%s: report valid %0b, want %0b", name, report[build].valid, e.report));
      end else if (e.report) begin
        if (report[build].kind != ERR_ACCESS || report[build].host != e.host ||
            report[build].haddr != e.haddr || report[build].scrub)
          fail($sformatf("%s: access report fields differ", name));
      end
    end
  endtask

  // ---- Random tables ----
  function automatic epm_host_t pick_owner();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) return epm_host_t'(OWNER_A);
    if (pick < 8) return epm_host_t'(OWNER_B);
    return epm_host_t'($urandom_range(0, MAX_HOSTS - 1));
  endfunction

  function automatic epm_extent_t random_extent();
    epm_extent_t entry;
    int unsigned pick;
    pick = $urandom_range(0, 9);
    entry.state = (pick < 4) ? EXT_ACTIVE : (pick < 6) ? EXT_CLEARING : (pick < 8) ? EXT_FREE : EXT_DRAINING;
    entry.owner = pick_owner();
    entry.dirty = 1'($urandom);
    return entry;
  endfunction

  // Bases from a small pool so that ranges overlap and addresses hit
  function automatic logic [HOST_EXT_W-1:0] pick_base();
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return 20'd3;
      2: return 20'd40;
      3: return 20'hFFFFC;
      4: return 20'd1000;
      default: return HOST_EXT_W'($urandom);
    endcase
  endfunction

  function automatic epm_range_t random_range();
    epm_range_t range;
    range.valid = ($urandom_range(0, 3) != 0);
    range.base  = pick_base();
    case ($urandom_range(
        0, 4
    ))
      0: range.count = '0;
      1: range.count = 10'd1;
      2: range.count = 10'($urandom_range(2, 8));
      3: range.count = 10'($urandom_range(500, 1023));
      default: range.count = 10'($urandom);
    endcase
    range.extent = ($urandom_range(0, 3) == 0) ? 9'($urandom_range(500, 511)) : 9'($urandom);
    return range;
  endfunction

  function automatic epm_host_t pick_msg_host();
    if ($urandom_range(0, 2) != 0)
      return ($urandom_range(0, 1) != 0) ? epm_host_t'(OWNER_A) : epm_host_t'(OWNER_B);
    return epm_host_t'($urandom_range(0, MAX_HOSTS - 1));
  endfunction

  // Host line address aimed at a range of that host, near its ends
  function automatic epm_haddr_t pick_addr(epm_host_t host);
    epm_range_t        range;
    logic       [47:0] byte_addr;
    longint            unit;
    epm_host_t         target;

    byte_addr = {$urandom, $urandom};
    if ($urandom_range(0, 7) == 0) return byte_addr[47:6];
    target = ($urandom_range(0, 1) != 0) ? epm_host_t'(DIRECT_LANE) : host;
    range  = ranges[target][$urandom_range(0, RANGES-1)];
    case ($urandom_range(
        0, 3
    ))
      0: unit = longint'(range.base);
      1: unit = longint'(range.base) + longint'(range.count) - 1;
      2: unit = longint'(range.base) + longint'(range.count);
      default: unit = longint'(range.base) + longint'($urandom_range(0, 1023));
    endcase
    byte_addr[47:28] = 20'(unit);
    return byte_addr[47:6];
  endfunction

  task automatic randomize_tables(bit full);
    int unsigned changes;
    if (full) begin
      for (int host = 0; host < MAX_HOSTS; host++)
      for (int r = 0; r < RANGES; r++) ranges[host][r] = random_range();
      for (int extent = 0; extent < EXTENTS; extent++) extents[extent] = random_extent();
      for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
        clear_active[slot] = 1'($urandom);
        clear_extent[slot] = 9'($urandom);
        for (int w = 0; w < REGIONS / 32; w++) clear_map[slot][w*32+:32] = $urandom;
      end
      return;
    end
    // The extent table and the maps change only through the update port
    changes = $urandom_range(0, 3);
    for (int i = 0; i < changes; i++) begin
      if ($urandom_range(0, 1) != 0) begin
        ranges[$urandom_range(0, MAX_HOSTS-1)][$urandom_range(0, RANGES-1)] = random_range();
      end else begin
        clear_active[$urandom_range(0, CLEAR_SLOTS-1)] = 1'($urandom);
      end
    end
  endtask

  // ---- Table writes of one cycle ----
  // A write is driven on the update port in the cycle it is made and reaches
  // the tables at the next cycle, as from the extent manager. Most are aimed
  // at the extent and region of the message in stage 1, and the rest keep
  // the tables changing elsewhere.
  function automatic epm_ext_update_t pick_update(int extent, epm_haddr_t line_addr);
    epm_ext_update_t        u;
    epm_extent_id_t         aim;
    logic            [47:0] byte_addr;

    byte_addr        = {line_addr, 6'b0};
    aim              = ((extent >= 0) && ($urandom_range(0, 1) != 0)) ? 9'(extent) : 9'($urandom);
    u                = '0;
    u.entry_write    = ($urandom_range(0, 3) == 0);
    u.entry_extent   = aim;
    u.entry          = random_extent();
    u.finish         = ($urandom_range(0, 7) == 0);
    u.finish_extent  = ($urandom_range(0, 1) != 0) ? aim : 9'($urandom);
    u.flip           = ($urandom_range(0, 11) == 0);
    u.flip_extent    = ($urandom_range(0, 1) != 0) ? aim : 9'($urandom);
    u.map_start      = ($urandom_range(0, 255) == 0);
    u.map_start_slot = CLEAR_SLOT_W'($urandom);
    u.map_set        = ($urandom_range(0, 3) == 0);
    u.map_set_slot   = CLEAR_SLOT_W'($urandom);
    u.map_set_region = ($urandom_range(0, 2) != 0) ? byte_addr[27:16] : 12'($urandom);
    return u;
  endfunction

  task automatic apply_update(epm_ext_update_t u);
    if (u.finish) begin
      extents[u.finish_extent].state = EXT_ACTIVE;
      extents[u.finish_extent].dirty = 1'b0;
    end
    if (u.entry_write) extents[u.entry_extent] = u.entry;
    if (u.map_set) clear_map[u.map_set_slot][u.map_set_region] = 1'b1;
    if (u.map_start) clear_map[u.map_start_slot] = '0;
  endtask

  // Extent entry and map bits that a stage 1 read returns this cycle
  function automatic stage1_t read_tables(stage1_t s1, epm_haddr_t line_addr);
    stage1_t               result;
    logic           [47:0] byte_addr;
    int                    region;
    epm_extent_id_t        extent;

    result    = s1;
    byte_addr = {line_addr, 6'b0};
    region    = int'(byte_addr[27:16]);
    extent    = 9'(s1.extent);
    result.entry = extents[extent];
    if (update.finish && (update.finish_extent == extent)) begin
      result.entry.state = EXT_ACTIVE;
      result.entry.dirty = 1'b0;
    end
    if (update.entry_write && (update.entry_extent == extent)) result.entry = update.entry;
    result.entry_forwarded = (result.entry != extents[extent]);
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      result.map[slot] = clear_map[slot][region];
      if (update.map_set && (int'(update.map_set_slot) == slot) &&
          (int'(update.map_set_region) == region))
        result.map[slot] = 1'b1;
      if (update.map_start && (int'(update.map_start_slot) == slot)) result.map[slot] = 1'b0;
      if (result.map[slot] != clear_map[slot][region]) result.map_forwarded = 1'b1;
    end
    result.stale = update.flip && (update.flip_extent == extent);
    return result;
  endfunction

  // Point a clear slot at an extent that the next messages are likely to use
  task automatic aim_slot(epm_haddr_t line_addr, epm_host_t host);
    stage1_t s1;
    s1 = ref_stage1(ranges[host], line_addr);
    if (s1.hit && !s1.past_end && ($urandom_range(0, 3) == 0)) begin
      clear_extent[$urandom_range(0, CLEAR_SLOTS-1)] = 9'(s1.extent);
    end
  endtask

  function automatic epm_status_e pick_status();
    case ($urandom_range(
        0, 19
    ))
      0, 1: return STS_MALFORMED;
      2: return STS_ACCESS;
      3: return STS_ABORT;
      default: return STS_OK;
    endcase
  endfunction

  // ---- Watchdog ----
  initial watchdog("tb_epm_addr_decode", WATCHDOG);

  // ---- Main sequence ----
  initial begin
    expect_t      pend_expect[BUILDS];
    expect_t      none;
    stage1_t      prev_s1    [BUILDS];
    epm_req_msg_t prev_msg;
    bit           prev_valid;
    bit           rst_now;
    bit           rst_prev;
    bit           prev_first;
    bit           pend_first;
    int unsigned  seed;
    int           aim_build;

    if (!$value$plusargs("seed=%d", seed)) seed = 32'd20417;
    void'($urandom(seed));
    none = '{default: 0};
    for (int b = 0; b < BUILDS; b++) pend_expect[b] = none;
    prev_valid = 1'b0;
    rst_prev   = 1'b1;
    prev_first = 1'b0;
    pend_first = 1'b0;

    randomize_tables(1'b1);
    update     = '0;
    msg_valid  = 1'b0;
    msg        = '0;
    chk_status = STS_OK;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Outputs registered at the last edge
      for (int b = 0; b < BUILDS; b++) begin
        if (pend_first && pend_expect[b].present) seen_reset_first[b]++;
        check_build(b, pend_expect[b]);
      end

      // Reset at the start and once in mid-traffic
      rst_now = (cycle < 4) || ((cycle >= RESET_AT) && (cycle < RESET_AT + 3));
      rst_n   = !rst_now;

      // Last cycle's table writes land, then stage 2 tables and check status
      // of the previous message, and the next message, which may steer a
      // clear slot onto its extent
      apply_update(update);
      randomize_tables(1'b0);
      chk_status = pick_status();
      msg_valid  = ($urandom_range(0, 9) < 8);
      msg.opcode = ($urandom_range(0, 1) != 0) ? 3'd2 : 3'd1;
      msg.host   = pick_msg_host();
      msg.tag    = 7'($urandom);
      msg.cls    = epm_class_e'($urandom_range(0, 1));
      msg.addr   = pick_addr(msg.host);
      for (int w = 0; w < LINE_BITS / 32; w++) msg.data[w*32+:32] = $urandom;
      if (msg_valid) aim_slot(msg.addr, msg.host);

      for (int b = 0; b < BUILDS; b++) begin
        if (prev_valid && !rst_now)
          pend_expect[b] = ref_stage2(b, prev_msg, prev_s1[b], chk_status);
        else pend_expect[b] = none;
      end
      pend_first = prev_first && prev_valid && !rst_now;

      // Stage 1 of the new message sees the ranges and tables driven now,
      // with this cycle's writes forwarded
      prev_s1[0] = ref_stage1(ranges[DIRECT_LANE], msg.addr);
      prev_s1[1] = ref_stage1(ranges[msg.host], msg.addr);
      aim_build = $urandom_range(0, BUILDS - 1);
      update = pick_update(prev_s1[aim_build].hit ? prev_s1[aim_build].extent : -1, msg.addr);
      if (rst_now) update = '0;
      for (int b = 0; b < BUILDS; b++) prev_s1[b] = read_tables(prev_s1[b], msg.addr);
      prev_msg   = msg;
      prev_valid = msg_valid && !rst_now;
      prev_first = !rst_now && rst_prev;
      rst_prev   = rst_now;
    end

    @(negedge clk);
    for (int b = 0; b < BUILDS; b++) check_build(b, pend_expect[b]);

    // Every case must have been reached in both builds
    for (int b = 0; b < BUILDS; b++) begin
      $display(
          "build %0d: ok %0d write %0d miss %0d past %0d free %0d draining %0d other %0d status %0d uncleared %0d clearing %0d overlap %0d zero-count %0d first-after-reset %0d forwarded entry %0d map %0d stale %0d",
          b, seen_ok[b], seen_write[b], seen_miss[b], seen_past_end[b], seen_free[b],
          seen_draining[b], seen_other_owner[b], seen_check_status[b], seen_uncleared[b],
          seen_clearing_ok[b], seen_overlap[b], seen_zero_count[b], seen_reset_first[b],
          seen_fwd_entry[b], seen_fwd_map[b], seen_stale[b]);
      if (seen_ok[b] == 0 || seen_write[b] == 0 || seen_miss[b] == 0 || seen_past_end[b] == 0 ||
          seen_free[b] == 0 || seen_draining[b] == 0 || seen_other_owner[b] == 0 ||
          seen_check_status[b] == 0 || seen_uncleared[b] == 0 || seen_clearing_ok[b] == 0 ||
          seen_overlap[b] == 0 || seen_zero_count[b] == 0 || seen_reset_first[b] == 0 ||
          seen_fwd_entry[b] == 0 || seen_fwd_map[b] == 0 || seen_stale[b] == 0)
        fail($sformatf("build %0d: a required case was never reached", b));
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("checked %0d messages", checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
