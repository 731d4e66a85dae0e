// ============================================================================
// epm_tb_pkg.sv  Testbench constants, random source and address map
// ============================================================================

package epm_tb_pkg;

  import epm_pkg::*;

  // ==========================================================================
  // Clocks
  // ==========================================================================

  localparam realtime CORE_PERIOD_PS = 1666.667;
  localparam realtime HOST_PERIOD_PS = 2000.0;
  localparam realtime NEVER          = 1.0e30;

  // ==========================================================================
  // Error log
  // ==========================================================================

  // Mismatches are counted and printed; the test ends through $fatal once
  // the count reaches the limit so that a flood of follow-on errors stays
  // readable.
  class epm_log;
    static int errors = 0;
    static int error_limit = 20;

    static function void error(input string text);
      errors++;
      $display("%t ERROR %s", $realtime, text);
      if (errors >= error_limit) begin
        $fatal(1, "stopping after %0d errors", errors);
      end
    endfunction

    static function void info(input string text);
      $display("%t %s", $realtime, text);
    endfunction
  endclass

  // ==========================================================================
  // Random source
  // ==========================================================================

  // Splitmix64 stream seeded once from $urandom, so that every object draws
  // its own repeatable sequence under +verilator+seed.
  class epm_random;
    local logic [63:0] state;

    function new(input logic [31:0] salt = 0);
      state = {$urandom(), $urandom()} ^ {32'h9E37_79B9, salt};
    endfunction

    function logic [63:0] next64();
      logic [63:0] mix;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      mix   = state;
      mix   = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mix   = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
      return mix ^ (mix >> 31);
    endfunction

    // Value in [low, high]
    function int range(input int low, input int high);
      logic [63:0] span;
      if (high <= low) return low;
      span = 64'(longint'(high) - longint'(low) + 1);
      return low + int'(next64() % span);
    endfunction

    function bit chance(input int percent);
      return range(0, 99) < percent;
    endfunction

    function epm_line_t line();
      epm_line_t value;
      for (int word = 0; word < LINE_BITS / 64; word++) value[64*word+:64] = next64();
      return value;
    endfunction

    function epm_beat_t beat();
      return BEAT_W'(next64());
    endfunction
  endclass

  // ==========================================================================
  // Device address map
  // ==========================================================================

  // Device line address: device byte address bits 36:6
  localparam int DLINE_W = DADDR_W - 6;
  typedef logic [DLINE_W-1:0] epm_dline_t;

  // Host line address fields (host byte address bits 47:6)
  function automatic logic [HOST_EXT_W-1:0] haddr_unit(input epm_haddr_t addr);
    return addr[HADDR_W-1-:HOST_EXT_W];
  endfunction

  function automatic epm_haddr_t haddr_make(input int unit, input int region, input int line);
    return {HOST_EXT_W'(unit), REGION_W'(region), 10'(line)};
  endfunction

  function automatic epm_dline_t dline_make(input epm_extent_id_t extent, input epm_haddr_t addr);
    return {extent, addr[21:0]};
  endfunction

  // Device byte address bit b is device line bit b - 6
  function automatic logic [SC_W-1:0] dline_sc(input epm_dline_t line);
    return line[3:2];
  endfunction

  function automatic epm_extent_id_t dline_extent(input epm_dline_t line);
    return line[DLINE_W-1-:EXTENT_W];
  endfunction

  function automatic logic [REGION_W-1:0] dline_region(input epm_dline_t line);
    return line[21:10];
  endfunction

  // The bank group sits directly above the subchannel, so consecutive
  // 256-byte granules of one subchannel rotate over the bank groups.
  function automatic epm_dram_addr_t dline_dram(input epm_dline_t line);
    epm_dram_addr_t dram;
    dram.col  = {line[10:7], line[1:0]};
    dram.bg   = line[6:4] ^ line[18:16];
    dram.bank = line[12:11] ^ line[15:14];
    dram.rank = line[13];
    dram.row  = line[30:14];
    return dram;
  endfunction

  // Inverse of dline_dram: the device line of a burst on a subchannel
  function automatic epm_dline_t dram_dline(input int sc, input epm_dram_addr_t dram);
    epm_dline_t line;
    line        = '0;
    line[30:14] = dram.row;
    line[13]    = dram.rank;
    line[12:11] = dram.bank ^ dram.row[1:0];
    line[10:7]  = dram.col[5:2];
    line[6:4]   = dram.bg ^ dram.row[4:2];
    line[3:2]   = 2'(sc);
    line[1:0]   = dram.col[1:0];
    return line;
  endfunction

  function automatic epm_dram_addr_t cmd_dram(input epm_phy_cmd_t cmd);
    epm_dram_addr_t dram;
    dram      = '0;
    dram.rank = cmd.rank;
    dram.bg   = cmd.bg;
    dram.bank = cmd.bank;
    dram.row  = cmd.row;
    dram.col  = cmd.col;
    return dram;
  endfunction

  // Lines of one subchannel in a 64 KB region, grouped by bank in the order
  // in which the banks first appear and kept in address order within a bank.
  // The hash takes its row bits from inside the region, so every extent
  // gives the same table.
  localparam int REGION_LINES = 1024;

  class epm_region_banks;
    epm_dram_addr_t bank_of[$];
    int             lines[$];
    int             first[$];
    int             count[$];

    function new(input int region, input int sc);
      epm_dline_t     line;
      epm_dram_addr_t dram;
      bit             known;

      // Banks in order of first appearance
      for (int offset = 0; offset < REGION_LINES; offset++) begin
        line = {EXTENT_W'(0), REGION_W'(region), 10'(offset)};
        if (int'(dline_sc(line)) != sc) continue;
        dram  = dline_dram(line);
        known = 1'b0;
        foreach (bank_of[index]) known |= same_bank(bank_of[index], dram);
        if (!known) bank_of.push_back(dram);
      end

      // Lines of each bank
      foreach (bank_of[index]) begin
        first.push_back(lines.size());
        for (int offset = 0; offset < REGION_LINES; offset++) begin
          line = {EXTENT_W'(0), REGION_W'(region), 10'(offset)};
          if (int'(dline_sc(line)) == sc && same_bank(bank_of[index], dline_dram(line))) begin
            lines.push_back(offset);
          end
        end
        count.push_back(lines.size() - first[index]);
      end
    endfunction

    static function bit same_bank(input epm_dram_addr_t left, input epm_dram_addr_t right);
      return left.rank == right.rank && left.bg == right.bg && left.bank == right.bank;
    endfunction
  endclass

  epm_region_banks region_tables[int];

  // Line offset within a region: bank number bank (modulo the banks the
  // region holds on the subchannel), line number col of that bank
  function automatic int region_line(input int region, input int sc, input int bank,
                                     input int col);
    int key;
    epm_region_banks banks;
    key = region * SUBCHANNELS + sc;
    if (!region_tables.exists(key)) region_tables[key] = new(region, sc);
    banks = region_tables[key];
    bank  = bank % banks.first.size();
    return banks.lines[banks.first[bank] + col % banks.count[bank]];
  endfunction

  function automatic string dline_text(input epm_dline_t line);
    epm_dram_addr_t dram;
    dram = dline_dram(line);
    return $sformatf("dline 0x%08h (sc %0d r%0d bg%0d b%0d row 0x%05h col %0d)", line,
                     dline_sc(line), dram.rank, dram.bg, dram.bank, dram.row, dram.col);
  endfunction

  // Line data as the DRAM holds it: beat k carries line bits 32k+31:32k
  function automatic epm_line_t burst_data(input epm_burst_t burst);
    epm_line_t line;
    for (int beat = 0; beat < BURST_BEATS; beat++) begin
      line[DATA_BEAT_W*beat+:DATA_BEAT_W] = burst[beat][DATA_BEAT_W-1:0];
    end
    return line;
  endfunction

  // ==========================================================================
  // Host request
  // ==========================================================================

  class epm_host_req;
    logic [OPC_W-1:0] opcode;
    epm_class_e       cls;
    epm_haddr_t       addr;
    epm_line_t        data;
    // Host field; the driver puts the port number here unless told not to
    epm_host_t        host;
    bit               keep_host;
    // Tag forced by a directed test, or -1 for a free one drawn at random
    int               tag;
    // Sent without holding a credit, to provoke a drop
    bit               no_credit;
    // Lane of the port, or -1 for the one its source serves
    int               lane;
    // Filled in by the driver
    int               port;
    realtime          sent;
    int               number;
    // Filled in by the scoreboard when the answer arrives
    realtime          answered;
    epm_status_e      rsp_status;
    epm_line_t        rsp_data;
    int               rsp_hint;

    function new(input logic [OPC_W-1:0] opcode = OPC_READ, input epm_class_e cls = CLASS_BW,
                 input epm_haddr_t addr = '0, input epm_line_t data = '0);
      this.opcode = opcode;
      this.cls    = cls;
      this.addr   = addr;
      this.data   = data;
      host        = '0;
      keep_host   = 1'b0;
      tag         = -1;
      no_credit   = 1'b0;
      lane        = -1;
      port        = -1;
      sent        = 0.0;
      number      = 0;
      answered    = 0.0;
      rsp_status  = STS_OK;
      rsp_data    = '0;
      rsp_hint    = -1;
    endfunction

    function string text();
      return $sformatf("port %0d lane %0d host %0d %s %s tag %0d addr 0x%011h", port, lane, host,
                       opcode == OPC_READ ? "read" : opcode == OPC_WRITE ? "write" :
                       $sformatf("opcode %0d", opcode), cls == CLASS_LAT ? "lat" : "bw", tag,
                       addr);
    endfunction
  endclass

  // ==========================================================================
  // DRAM back door
  // ==========================================================================

  // Implemented by the testbench top, which owns the device model instances
  virtual class epm_backdoor;
    pure virtual function epm_burst_t peek(input int sc, input epm_dram_addr_t dram);
    pure virtual function void poke(input int sc, input epm_dram_addr_t dram,
                                    input epm_burst_t burst);
    pure virtual function void flip(input int sc, input epm_dram_addr_t dram, input int beat,
                                    input epm_beat_t mask);
    pure virtual function longint unsigned violations(input int sc);
    pure virtual function longint unsigned dram_clock(input int sc);
  endclass

  // ==========================================================================
  // Probe window
  // ==========================================================================

  // A test holds probe_window high over its measurement. The probe of the
  // direct testbench then counts its empty column slots over that span only
  // and prints the table when the window closes, before the test's checks.
  bit probe_window = 1'b0;

  // ==========================================================================
  // Plusargs
  // ==========================================================================

  function automatic int plusarg_int(input string name, input int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

endpackage
