// ============================================================================
// epm_tests_maint_pkg.sv  Error log, scrub and firmware queue tests
// ============================================================================

package epm_tests_maint_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_scoreboard_pkg::*;
  import epm_fw_cfg_pkg::*;
  import epm_host_agent_pkg::*;
  import epm_phy_monitor_pkg::*;
  import epm_env_pkg::*;
  import epm_test_base_pkg::*;
  import epm_tests_corner_pkg::*;

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam int KIND_CE = 0;
  localparam int KIND_UE = 1;
  localparam int CLEAR_REARM = 4;
  localparam int COUNT_MAX = 65535;

  // FIRST_INFO: VALID 0, KIND 2:1, SCRUB 3, SC 5:4, RANK 6, BG 10:8,
  // BANK 13:12, HOST 19:16, SYNDROME 31:24. FIRST_RC: ROW 16:0, COL 29:24.
  // Every other bit reads zero.
  localparam logic [31:0] INFO_UNLISTED = 32'h00F0_C880;
  localparam logic [31:0] RC_UNLISTED = 32'hC0FE_0000;

  // Check matrix columns of data bits 0 to 31 (specification, section 5.1)
  localparam logic [7:0] DATA_COLUMNS[DATA_BEAT_W] = '{
      8'h07, 8'h0E, 8'h1C, 8'h38, 8'h70, 8'hE0, 8'hC1, 8'h83,
      8'h0B, 8'h16, 8'h2C, 8'h58, 8'hB0, 8'h61, 8'hC2, 8'h85,
      8'h13, 8'h26, 8'h4C, 8'h98, 8'h31, 8'h62, 8'hC4, 8'h89,
      8'h15, 8'h2A, 8'h54, 8'hA8, 8'h51, 8'hA2, 8'h45, 8'h8A
  };

  localparam int FWQ_COUNT_W = 5;
  localparam int STATUS_FWQ_IDLE = 8;

  // ==========================================================================
  // Base of the error log tests
  // ==========================================================================

  virtual class epm_maint_test extends epm_corner_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    function void plant(input epm_dline_t dline, input int beat, input epm_beat_t mask);
      env.backdoor.flip(int'(dline_sc(dline)), dline_dram(dline), beat, mask);
    endfunction

    function epm_burst_t stored(input epm_dline_t dline);
      return env.backdoor.peek(int'(dline_sc(dline)), dline_dram(dline));
    endfunction

    task counter(input epm_apb_addr_t addr, output int count);
      env.fw.read_counter(addr, count);
    endtask

    task scrub_counts(output int ce, output int ue);
      logic [31:0] data;
      env.apb.read(REG_ERR_SCRUB, data);
      ce = int'(data[15:0]);
      ue = int'(data[31:16]);
    endtask

    // Capture of an ECC detection, checked field by field against the line.
    // The syndrome is returned for the caller to judge.
    task check_ecc_capture(input int kind, input bit scrub, input epm_dline_t dline,
                           input string what, output logic [7:0] syndrome);
      logic           [31:0] info;
      logic           [31:0] row_col;
      logic           [31:0] low;
      logic           [31:0] high;
      epm_dram_addr_t        dram;
      dram = dline_dram(dline);
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_RC, row_col);
      env.apb.read(REG_FIRST_HA_LO, low);
      env.apb.read(REG_FIRST_HA_HI, high);
      syndrome = info[31:24];
      if (!info[0] || int'(info[2:1]) != kind || info[3] != scrub || info[5:4] != dline_sc(
              dline
          ) || info[6] != dram.rank || info[10:8] != dram.bg || info[13:12] != dram.bank ||
              info[19:16] != 4'h0 || row_col[16:0] != dram.row || row_col[29:24] != dram.col) begin
        epm_log::error($sformatf(
                       "%s: capture 0x%08h 0x%08h, expected a %s %s detection at %s",
                       what,
                       info,
                       row_col,
                       scrub ? "scrub" : "host",
                       kind == KIND_UE ? "UE" : "CE",
                       dline_text(
                           dline
                       )
                       ));
      end
      if ((info & INFO_UNLISTED) != 0 || (row_col & RC_UNLISTED) != 0) begin
        epm_log::error($sformatf(
                       "%s: unlisted capture bits set in 0x%08h 0x%08h", what, info, row_col));
      end
      if (low != 0 || high != 0) begin
        epm_log::error($sformatf(
                       "%s: host address 0x%08h_%08h captured for an ECC detection", what, high, low
                       ));
      end
    endtask
  endclass

  // ==========================================================================
  // Syndrome and fields of every ECC capture
  // ==========================================================================

  // A fault in the check bits alone has the fault mask as its syndrome, and
  // a single data-bit fault has the bit's column of the check matrix. Two
  // faults in one beat give the sum of their columns and are uncorrectable.
  class epm_test_errlog_syndrome extends epm_maint_test;
    localparam int LINES = 8;
    localparam int INTERVAL = 1500;
    localparam int DETECT_LIMIT = 4 * INTERVAL;
    localparam int SCRUB_CE_LINE = 2;
    localparam int SCRUB_UE_LINE = 3;

    int                host;
    epm_host_req       writes     [      LINES];
    epm_dline_t        dlines     [      LINES];
    int                next_line;
    logic        [7:0] data_column[DATA_BEAT_W];

    function new(input epm_env env);
      super.new(env);
      next_line = 0;
    endfunction

    // A syndrome is corrected when it is one check bit or one data column
    static function bit correctable(input logic [7:0] syndrome);
      if ($countones(syndrome) == 1) return 1'b1;
      foreach (DATA_COLUMNS[index]) if (DATA_COLUMNS[index] == syndrome) return 1'b1;
      return 1'b0;
    endfunction

    // One host read of a line with faults planted in some beats. The line is
    // restored afterwards.
    task ecc_case(input string what, input int beats[$], input epm_beat_t masks[$],
                  input bit uncorrectable, input bit known, input logic [7:0] expected,
                  output logic [7:0] syndrome);
      epm_host_req        read;
      epm_dline_t         dline;
      int                 index;
      int                 ce_before;
      int                 ue_before;
      int                 ce_after;
      int                 ue_after;
      logic        [31:0] status;
      index     = next_line;
      next_line = (next_line + 1) % LINES;
      dline     = dlines[index];

      env.apb.write(REG_INT_STATUS, 32'(1) << IRQ_CE | 32'(1) << IRQ_UE);
      env.apb.write(REG_ERR_CLEAR, 32'(1) << CLEAR_REARM);
      counter(REG_ERR_CE, ce_before);
      counter(REG_ERR_UE, ue_before);
      foreach (beats[fault]) plant(dline, beats[fault], masks[fault]);
      if (uncorrectable) env.sb.poisoned[dline] = 1'b1;
      read = send(host, OPC_READ, index % 2 ? CLASS_LAT : CLASS_BW, writes[index].addr);
      wait_answer(read, 40000);

      // One detection per read, counted before its response
      counter(REG_ERR_CE, ce_after);
      counter(REG_ERR_UE, ue_after);
      if (ce_after - ce_before != (uncorrectable ? 0 : 1) ||
          ue_after - ue_before != (uncorrectable ? 1 : 0)) begin
        epm_log::error($sformatf(
                       "%s: CE +%0d UE +%0d, expected one %s",
                       what,
                       ce_after - ce_before,
                       ue_after - ue_before,
                       uncorrectable ? "UE" : "CE"
                       ));
      end
      env.apb.read(REG_INT_STATUS, status);
      if (status[IRQ_CE] != !uncorrectable || status[IRQ_UE] != uncorrectable) begin
        epm_log::error($sformatf(
                       "%s: INT_STATUS 0x%02h, expected only the %s bit of the two",
                       what,
                       status,
                       uncorrectable ? "UE" : "CE"
                       ));
      end
      check_ecc_capture(uncorrectable ? KIND_UE : KIND_CE, 1'b0, dline, what, syndrome);
      if (known && syndrome != expected) begin
        epm_log::error($sformatf("%s: syndrome 0x%02h, expected 0x%02h", what, syndrome, expected));
      end

      foreach (beats[fault]) plant(dline, beats[fault], masks[fault]);
      env.sb.poisoned.delete(dline);
    endtask

    // Faults in the check bits of one beat
    task check_bits_case(input int beat, input logic [7:0] bits);
      logic [7:0] syndrome;
      ecc_case($sformatf("check bits 0x%02h in beat %0d", bits, beat), '{beat}, '{{bits, 32'h0}},
               !correctable(bits), 1'b1, bits, syndrome);
    endtask

    // Scrub detections of two lines ahead of the walker: a CE with its
    // write-back, and a UE line whose lowest faulty beat is correctable
    task scrub_cases();
      epm_dline_t       ce_line;
      epm_dline_t       ue_line;
      epm_burst_t       clean;
      epm_burst_t       planted;
      logic       [7:0] syndrome;
      int               ce;
      int               ue;
      int               waited;
      ce_line = own_dline(host, own_line(0, SCRUB_CE_LINE));
      ue_line = own_dline(host, own_line(0, SCRUB_UE_LINE));
      clean   = stored(ce_line);
      plant(ce_line, 11, 40'h20_0000_0000);
      plant(ue_line, 3, 40'h04_0000_0000);
      plant(ue_line, 6, 40'hC0_0000_0000);
      planted = stored(ue_line);
      env.sb.poisoned[ue_line] = 1'b1;
      env.sb.corrupted[ce_line] = 1'b1;

      env.apb.write(REG_ERR_CLEAR, 32'(1) << CLEAR_REARM | 32'(1) << 5);
      env.apb.write(REG_SCRUB_RATE, 32'd64);
      env.apb.write(REG_SCRUB_CTRL, {24'(INTERVAL), 7'h0, 1'b1});

      // The walker reaches the CE line one interval before the UE line
      waited = 0;
      do begin
        env.wait_cycles(4);
        waited += 4;
        scrub_counts(ce, ue);
      end while (ce == 0 && ue == 0 && waited < DETECT_LIMIT);
      if (ce != 1 || ue != 0) begin
        epm_log::error($sformatf(
                       "scrub CE %0d UE %0d after %0d cycles, expected the CE alone", ce, ue, waited
                       ));
      end
      check_ecc_capture(KIND_CE, 1'b1, ce_line, "scrub CE", syndrome);
      if (syndrome != 8'h20)
        epm_log::error($sformatf("scrub CE: syndrome 0x%02h, expected 0x20", syndrome));
      env.apb.write(REG_ERR_CLEAR, 32'(1) << CLEAR_REARM);

      waited = 0;
      do begin
        env.wait_cycles(4);
        waited += 4;
        scrub_counts(ce, ue);
      end while (ue == 0 && waited < DETECT_LIMIT);
      env.apb.write(REG_SCRUB_CTRL, 32'h0);
      if (ce != 1 || ue != 1) begin
        epm_log::error($sformatf(
                       "scrub CE %0d UE %0d after %0d more cycles, expected 1 each", ce, ue, waited
                       ));
      end
      check_ecc_capture(KIND_UE, 1'b1, ue_line, "scrub UE", syndrome);
      if (syndrome != 8'h04)
        epm_log::error($sformatf("scrub UE: syndrome 0x%02h, expected 0x04 of beat 3", syndrome));

      // Written back corrected, and the uncorrectable line left alone
      waited = 0;
      while (stored(
          ce_line
      ) != clean && waited < 2000) begin
        env.wait_cycles(16);
        waited += 16;
      end
      if (stored(ce_line) != clean)
        epm_log::error({"scrub CE line not written back: ", dline_text(ce_line)});
      else env.sb.corrupted.delete(ce_line);
      env.wait_cycles(2 * INTERVAL);
      if (stored(ue_line) != planted)
        epm_log::error({"scrub UE line written: ", dline_text(ue_line)});
      plant(ue_line, 3, 40'h04_0000_0000);
      plant(ue_line, 6, 40'hC0_0000_0000);
      env.sb.poisoned.delete(ue_line);
    endtask

    virtual task run();
      epm_host_req       scrub_writes[    2];
      int                regions     [LINES];
      int                offsets     [LINES];
      logic        [7:0] syndrome;
      logic        [7:0] pair;
      use_queues();
      host = mem(0);
      env.bring_up();

      // Lines on every subchannel, both ranks and three bank groups
      regions = '{0, 0, 9, 9, 22, 22, 0, 9};
      offsets = '{1, 10, 15, 80, 301, 522, 772, 997};
      for (int index = 0; index < LINES; index++) begin
        writes[index] = send(host, OPC_WRITE, CLASS_BW, own_line(regions[index], offsets[index]));
        dlines[index] = own_dline(host, writes[index].addr);
      end
      scrub_writes[0] = send(host, OPC_WRITE, CLASS_BW, own_line(0, SCRUB_CE_LINE));
      scrub_writes[1] = send(host, OPC_WRITE, CLASS_BW, own_line(0, SCRUB_UE_LINE));
      foreach (writes[index]) wait_answer(writes[index], 80000);
      wait_answer(scrub_writes[0], 80000);
      wait_answer(scrub_writes[1], 80000);
      env.wait_quiet();
      foreach (writes[index]) wait_landed(dlines[index], writes[index].data);
      wait_landed(own_dline(host, scrub_writes[0].addr), scrub_writes[0].data);
      wait_landed(own_dline(host, scrub_writes[1].addr), scrub_writes[1].data);

      // Each check bit alone, then even numbers of check bits
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        check_bits_case((2 * bit_index + 1) % BURST_BEATS, 8'(1) << bit_index);
      end
      check_bits_case(0, 8'h03);
      check_bits_case(15, 8'h84);
      check_bits_case(7, 8'h5A);

      // Each data bit alone, against its column
      for (int bit_index = 0; bit_index < DATA_BEAT_W; bit_index++) begin
        ecc_case($sformatf("data bit %0d in beat %0d", bit_index, bit_index % BURST_BEATS),
                 '{bit_index % BURST_BEATS}, '{40'(1) << bit_index}, 1'b0, 1'b1,
                 DATA_COLUMNS[bit_index], data_column[bit_index]);
      end

      // Two faults in one beat: two data bits, and a data bit with a check bit
      pair = DATA_COLUMNS[4] ^ DATA_COLUMNS[27];
      ecc_case("data bits 4 and 27 in beat 12", '{12}, '{40'h00_0800_0010}, 1'b1, 1'b1, pair,
               syndrome);
      pair = DATA_COLUMNS[9] ^ 8'h40;
      ecc_case("data bit 9 and check bit 6 in beat 5", '{5}, '{40'h40_0000_0200}, 1'b1, 1'b1, pair,
               syndrome);

      // Several faulty beats make one detection, UE if any beat is, with the
      // syndrome of the lowest faulty beat
      ecc_case("CE in beat 2 below a UE in beat 5", '{2, 5}, '{40'h08_0000_0000, 40'h03_0000_0000},
               1'b1, 1'b1, 8'h08, syndrome);
      ecc_case("UE in beat 4 below a CE in beat 9", '{4, 9}, '{40'h30_0000_0000, 40'h01_0000_0000},
               1'b1, 1'b1, 8'h30, syndrome);
      ecc_case("CE in beats 1 and 14", '{1, 14}, '{40'h01_0000_0000, 40'h80_0000_0000}, 1'b0, 1'b1,
               8'h01, syndrome);
      ecc_case("data bit 31 in beat 0 and a check bit in beat 15", '{0, 15},
               '{40'h00_8000_0000, 40'h02_0000_0000}, 1'b0, 1'b1, DATA_COLUMNS[31], syndrome);
      ecc_case("CE in every beat", '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15},
               '{
                   40'h01_0000_0000,
                   40'h02_0000_0000,
                   40'h04_0000_0000,
                   40'h08_0000_0000,
                   40'h10_0000_0000,
                   40'h20_0000_0000,
                   40'h40_0000_0000,
                   40'h80_0000_0000,
                   40'h00_0000_0001,
                   40'h00_0000_0002,
                   40'h00_0000_0004,
                   40'h00_0000_0008,
                   40'h00_0000_0010,
                   40'h00_0000_0020,
                   40'h00_0000_0040,
                   40'h00_0000_0080
               },
               1'b0, 1'b1, 8'h01, syndrome);

      scrub_cases();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Error counters driven to their limit
  // ==========================================================================

  // Every port sends malformed messages, access errors and host reads of
  // lines with correctable and with uncorrectable errors, in turn, so that
  // ERR_MALFORM, ERR_ACCESS, ERR_CE and ERR_UE pass 65,535 together.
  class epm_error_source extends epm_host_source;
    localparam int KINDS = 4;

    epm_random  random;
    int         host;
    epm_haddr_t ce_lines[    $];
    epm_haddr_t ue_lines[    $];
    int         left    [KINDS];
    int         turn;

    function new(input int host);
      this.host = host;
      random    = new(32'(100 + host));
      turn      = 0;
      foreach (left[kind]) left[kind] = 0;
    endfunction

    function void add(input int count);
      foreach (left[kind]) left[kind] += count;
    endfunction

    virtual function int pending();
      return left[0] + left[1] + left[2] + left[3];
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          kind;
      for (int step = 0; step < KINDS; step++) begin
        kind = (turn + step) % KINDS;
        if (left[kind] == 0) continue;
        turn = (kind + 1) % KINDS;
        left[kind]--;
        req      = new();
        req.host = epm_host_t'(host);
        req.cls  = random.chance(25) ? CLASS_LAT : CLASS_BW;
        case (kind)
          0: begin
            req.opcode = random.chance(50) ? 3'd0 : 3'(random.range(3, 7));
            req.addr   = haddr_make(UNIT_OWN, 0, random.range(0, 1023));
          end
          1: begin
            req.opcode = random.chance(50) ? OPC_READ : OPC_WRITE;
            req.addr = haddr_make(UNIT_NONE + random.range(0, 255), random.range(0, 4095),
                                  random.range(0, 1023));
            if (req.opcode == OPC_WRITE) req.data = random.line();
          end
          2: begin
            req.opcode = OPC_READ;
            req.addr   = ce_lines[random.range(0, ce_lines.size()-1)];
          end
          default: begin
            req.opcode = OPC_READ;
            req.addr   = ue_lines[random.range(0, ue_lines.size()-1)];
          end
        endcase
        return req;
      end
      return null;
    endfunction
  endclass

  class epm_test_errlog_saturate extends epm_maint_test;
    localparam int FAULTY_PER_HOST = 8;
    // Reports of each kind from every host before the counters are read
    localparam int FIRST_ROUND = (COUNT_MAX - 3) / DIRECT_PORTS;

    epm_error_source sources   [DIRECT_PORTS];
    bit              bank_taken[int];
    epm_apb_addr_t   counters[           4];
    int              causes  [           4];
    string           names   [           4];

    function new(input epm_env env);
      super.new(env);
      counters = '{REG_ERR_MALFORM, REG_ERR_ACCESS, REG_ERR_CE, REG_ERR_UE};
      causes   = '{IRQ_MALFORM, IRQ_ACCESS, IRQ_CE, IRQ_UE};
      names    = '{"ERR_MALFORM", "ERR_ACCESS", "ERR_CE", "ERR_UE"};
    endfunction

    task expect_counts(input int expected, input string when);
      int count;
      foreach (counters[index]) begin
        counter(counters[index], count);
        epm_log::info($sformatf("%s %s: %0d", names[index], when, count));
        if (count != expected) begin
          epm_log::error($sformatf("%s %s: %0d, expected %0d", names[index], when, count, expected
                         ));
        end
      end
    endtask

    task expect_causes(input bit expected, input string when);
      logic [31:0] status;
      env.apb.read(REG_INT_STATUS, status);
      foreach (causes[index]) begin
        if (status[causes[index]] != expected) begin
          epm_log::error($sformatf(
                         "INT_STATUS bit %0d (%s) is %0d %s, expected %0d",
                         causes[index],
                         names[index],
                         status[causes[index]],
                         when,
                         expected
                         ));
        end
      end
    endtask

    // Lines of a host, the same number on every subchannel, each on a bank
    // that no line taken before uses. The search starts in a region of the
    // host's own, so that each host has its region cleared once.
    function void distinct_lines(input int host, input int index, ref epm_haddr_t lines[$]);
      epm_haddr_t     addr;
      epm_dline_t     dline;
      epm_dram_addr_t dram;
      int             key;
      int             taken[SUBCHANNELS];
      foreach (taken[sc]) taken[sc] = 0;
      for (int step = 0; step < 16 && lines.size() < 2 * FAULTY_PER_HOST; step++) begin
        for (int line = 0; line < 1024 && lines.size() < 2 * FAULTY_PER_HOST; line++) begin
          addr  = own_line((index + DIRECT_PORTS * step) % 16, line);
          dline = own_dline(host, addr);
          dram  = dline_dram(dline);
          key   = ((int'(dline_sc(dline)) * RANKS + int'(dram.rank)) * BANK_GROUPS + int'(dram.bg)) *
              BANKS_PER_BG + int'(dram.bank);
          if (bank_taken.exists(key) || taken[dline_sc(dline)] == 2 * FAULTY_PER_HOST / SUBCHANNELS)
            continue;
          bank_taken[key] = 1'b1;
          taken[dline_sc(dline)]++;
          lines.push_back(addr);
        end
      end
      if (lines.size() != 2 * FAULTY_PER_HOST) begin
        $fatal(1, "host %0d: %0d lines on banks of their own, expected %0d", host, lines.size(),
               2 * FAULTY_PER_HOST);
      end
    endfunction

    // The first hosts send count reports of every kind; the run is quiet after
    task round(input int count, input int hosts = DIRECT_PORTS);
      for (int host = 0; host < hosts; host++) sources[host].add(count);
      env.wait_quiet(2000000);
    endtask

    virtual task run();
      epm_host_req writes [$];
      epm_dline_t  line;
      int          host;
      if (env.switched) $fatal(1, "errlog_saturate runs in the direct build");
      use_queues();

      // Faulty lines, written first so that the clear is behind them. Each
      // takes a bank of its subchannel that no other faulty line uses, so
      // that every read of the run after the first to a bank hits its row.
      env.bring_up();
      for (int index = 0; index < DIRECT_PORTS; index++) begin
        epm_haddr_t lines[$];
        host          = mem(index);
        sources[host] = new(host);
        distinct_lines(host, index, lines);
        foreach (lines[number]) writes.push_back(send(host, OPC_WRITE, CLASS_BW, lines[number]));
      end
      foreach (writes[index]) wait_answer(writes[index], 80000);
      env.wait_quiet();
      foreach (writes[index]) begin
        host = int'(writes[index].port);
        line = own_dline(host, writes[index].addr);
        wait_landed(line, writes[index].data);
        if (index % (2 * FAULTY_PER_HOST) < FAULTY_PER_HOST) begin
          plant(line, index % BURST_BEATS, 40'h10_0000_0000);
          sources[host].ce_lines.push_back(writes[index].addr);
        end else begin
          plant(line, index % BURST_BEATS, 40'h81_0000_0000);
          env.sb.poisoned[line] = 1'b1;
          sources[host].ue_lines.push_back(writes[index].addr);
        end
      end
      for (int index = 0; index < DIRECT_PORTS; index++) env.agents[index].source = sources[index];
      env.apb.write(REG_INT_STATUS, 32'h7F);

      // Exact three short of the limit, exact at it, and held past it
      round(FIRST_ROUND);
      expect_counts(DIRECT_PORTS * FIRST_ROUND, "three short of the limit");
      round(1, COUNT_MAX - DIRECT_PORTS * FIRST_ROUND);
      expect_counts(COUNT_MAX, "at the limit");
      expect_causes(1'b1, "at the limit");
      env.apb.write(REG_INT_STATUS, 32'h7F);
      expect_causes(1'b0, "after clearing them");
      round(2);
      expect_counts(COUNT_MAX, "after eight reports more");
      expect_causes(1'b1, "after reports that found their counter held");

      // Cleared from the limit, counting resumes from zero
      env.apb.write(REG_ERR_CLEAR, 32'h0F);
      expect_counts(0, "after ERR_CLEAR");
      round(1);
      expect_counts(DIRECT_PORTS, "one report per host later");

      foreach (writes[index]) begin
        host = int'(writes[index].port);
        line = own_dline(host, writes[index].addr);
        if (index % (2 * FAULTY_PER_HOST) < FAULTY_PER_HOST) begin
          plant(line, index % BURST_BEATS, 40'h10_0000_0000);
        end else begin
          plant(line, index % BURST_BEATS, 40'h81_0000_0000);
          env.sb.poisoned.delete(line);
        end
      end
      env.finish();
    endtask

  endclass

  // ==========================================================================
  // Firmware command queue: PREab, full queue, overflow and undefined ops
  // ==========================================================================

  // Refresh is off and the page timer is long (ADAPTIVE 0, PAGE_MAX 255), so
  // a lone read leaves its row open for 260 core cycles and only the firmware
  // queue can close it earlier.
  class epm_test_fwq_queue extends epm_maint_test;
    localparam int SC = 1;
    localparam int PAGE_MAX = 255;
    localparam int LONG_WAIT = 3000;
    localparam int BATCH = FWQ_DEPTH + 1;
    // Cycles allowed from the end of a push until no host command starts
    localparam int STOP_CYCLES = 32;

    function new(input epm_env env);
      super.new(env);
      env.setup.refresh.enable = 1'b0;
      early_write(REG_PAGE, {15'h0, 1'b0, 8'(PAGE_MAX), 8'd8});
    endfunction

    task push(input epm_fw_op_e op, input int rank, input int mr_addr, input int mr_data,
              input int wait_cycles);
      env.apb.write(fwq_addr(SC, FWQ_DATA_OFS), {4'h0, 12'(wait_cycles), 8'(mr_data), 8'(mr_addr)});
      env.apb.write(fwq_addr(SC, FWQ_PUSH_OFS), {27'h0, 1'(rank), 1'b0, 3'(op)});
    endtask

    task fwq_status(output int count, output bit idle, output bit overflow);
      logic [31:0] status;
      env.apb.read(fwq_addr(SC, FWQ_STATUS_OFS), status);
      count    = int'(status[FWQ_COUNT_W-1:0]);
      idle     = status[FWQ_STATUS_IDLE];
      overflow = status[FWQ_STATUS_OVERRUN];
      if ((status & ~32'h0000_031F) != 0) begin
        epm_log::error($sformatf("FWQ_STATUS 0x%08h has unlisted bits set", status));
      end
    endtask

    task expect_fwq(input int count, input bit idle, input bit overflow, input string when);
      int seen_count;
      bit seen_idle;
      bit seen_overflow;
      fwq_status(seen_count, seen_idle, seen_overflow);
      if (seen_count != count || seen_idle != idle || seen_overflow != overflow) begin
        epm_log::error($sformatf(
                       "FWQ_STATUS %s: COUNT %0d IDLE %0d OVERFLOW %0d, expected %0d %0d %0d",
                       when,
                       seen_count,
                       seen_idle,
                       seen_overflow,
                       count,
                       idle,
                       overflow
                       ));
      end
    endtask

    task wait_idle(input int limit);
      int count;
      bit idle;
      bit overflow;
      int waited;
      waited = 0;
      do begin
        env.wait_cycles(8);
        waited += 8;
        fwq_status(count, idle, overflow);
      end while (!idle && waited < limit);
      if (!idle)
        epm_log::error($sformatf("firmware queue %0d not idle after %0d cycles", SC, waited));
    endtask

    // Index of the first command of a kind and rank on the subchannel at or
    // after a position of the log
    function int find_cmd(input int from, input epm_cmd_e kind, input int rank);
      for (int index = from; index < events.size(); index++) begin
        if (events[index].sc == SC && events[index].cmd.cmd == kind &&
            int'(events[index].cmd.rank) == rank) begin
          return index;
        end
      end
      return -1;
    endfunction

    function int host_cmds(input int sc, input longint first, input longint last);
      int count;
      count = 0;
      foreach (events[index]) begin
        if (events[index].sc != sc || events[index].clock < first || events[index].clock > last)
          continue;
        if (events[index].cmd.cmd inside {CMD_ACT, CMD_RD, CMD_WR}) count++;
      end
      return count;
    endfunction

    // Every bank of the rank closed when each command of the list issues
    function void check_closed(input int from, input int upto);
      bit           open_bank[RANKS][BANK_GROUPS][BANKS_PER_BG];
      epm_phy_cmd_t cmd;
      foreach (open_bank[rank, group, bank]) open_bank[rank][group][bank] = 1'b0;
      for (int index = 0; index <= upto && index < events.size(); index++) begin
        if (events[index].sc != SC) continue;
        cmd = events[index].cmd;
        if (index >= from && cmd.cmd inside {CMD_MRW, CMD_MPC, CMD_REFAB}) begin
          for (int group = 0; group < BANK_GROUPS; group++) begin
            for (int bank = 0; bank < BANKS_PER_BG; bank++) begin
              if (open_bank[cmd.rank][group][bank]) begin
                epm_log::error($sformatf(
                               "%s to rank %0d at DRAM clock %0d with bg%0d b%0d open",
                               cmd.cmd.name(),
                               cmd.rank,
                               events[index].clock,
                               group,
                               bank
                               ));
              end
            end
          end
        end
        case (cmd.cmd)
          CMD_ACT: open_bank[cmd.rank][cmd.bg][cmd.bank] = 1'b1;
          CMD_PRE: open_bank[cmd.rank][cmd.bg][cmd.bank] = 1'b0;
          CMD_RD, CMD_WR: if (cmd.ap) open_bank[cmd.rank][cmd.bg][cmd.bank] = 1'b0;
          CMD_PREAB: begin
            for (int group = 0; group < BANK_GROUPS; group++) begin
              for (int bank = 0; bank < BANKS_PER_BG; bank++)
              open_bank[cmd.rank][group][bank] = 1'b0;
            end
          end
          CMD_PRESB: begin
            for (int group = 0; group < BANK_GROUPS; group++)
            open_bank[cmd.rank][group][cmd.bank] = 1'b0;
          end
          default: ;
        endcase
      end
    endfunction

    // A lone read opens a row of the rank, and a firmware command for the
    // rank must close it with a PREab before it issues
    task open_row_case(input epm_fw_op_e op, input int region);
      epm_host_req    read;
      epm_dram_addr_t dram;
      int             start;
      int             rd_at;
      int             preab_at;
      int             command_at;
      int             waited;
      epm_cmd_e       kind;
      kind = op == FW_MRW ? CMD_MRW : CMD_REFAB;
      env.apb.write(fwq_addr(SC, FWQ_DATA_OFS), {16'h0, 8'h5C, 8'd12});
      start  = events.size();
      read   = send(mem(0), OPC_READ, CLASS_LAT, bank_line(region, SC, 2, 9));
      dram   = own_dram(mem(0), read.addr);

      // The push follows the RD at once, so that nothing else of the
      // subchannel can close the row first
      rd_at  = -1;
      waited = 0;
      while (rd_at < 0 && waited < 4000) begin
        env.wait_cycles(1);
        waited++;
        for (int index = start; index < events.size(); index++) begin
          if (events[index].sc == SC && events[index].cmd.cmd == CMD_RD && at_bank(
                  events[index].cmd, dram
              )) begin
            rd_at = index;
            break;
          end
        end
      end
      env.apb.write(fwq_addr(SC, FWQ_PUSH_OFS), {27'h0, dram.rank, 1'b0, 3'(op)});
      wait_answer(read);
      wait_idle(4000);
      env.wait_cycles(20);
      if (rd_at < 0) begin
        epm_log::error($sformatf("%s case: no RD of the read at the PHY", op.name()));
        return;
      end
      if (events[rd_at].cmd.ap)
        epm_log::error(
            $sformatf(
            "%s case: the lone RD carried auto-precharge with PAGE_MAX %0d", op.name(), PAGE_MAX));
      preab_at   = find_cmd(rd_at, CMD_PREAB, int'(dram.rank));
      command_at = find_cmd(rd_at, kind, int'(dram.rank));
      if (command_at < 0) begin
        epm_log::error($sformatf("%s case: the firmware command never issued", op.name()));
      end else if (preab_at < 0 || preab_at > command_at) begin
        epm_log::error(
            $sformatf(
            "%s case: no PREab of rank %0d between the RD and the command", op.name(), dram.rank));
      end else begin
        for (int index = rd_at + 1; index < preab_at; index++) begin
          if (events[index].sc == SC && events[index].cmd.cmd inside {CMD_PRE, CMD_PRESB} &&
              at_bank(
                  events[index].cmd, dram
              )) begin
            epm_log::error($sformatf(
                           "%s case: the row was closed by %s before the PREab",
                           op.name(),
                           events[index].cmd.cmd.name()
                           ));
          end
        end
        if (events[command_at].clock - events[rd_at].clock >= longint'(PAGE_MAX * SLOTS)) begin
          epm_log::error($sformatf(
                         "%s case: the command came %0d DRAM clocks after the RD, past the page timer",
                         op.name(),
                         events[command_at].clock - events[rd_at].clock
                         ));
        end
        if (kind == CMD_MRW && (events[command_at].cmd.mr_addr != 8'd12 ||
                                events[command_at].cmd.mr_data != 8'h5C)) begin
          epm_log::error($sformatf(
                         "MRW carries mr 0x%02h data 0x%02h, expected 0x0c and 0x5c",
                         events[command_at].cmd.mr_addr,
                         events[command_at].cmd.mr_data
                         ));
        end
        epm_log::info($sformatf(
                      "%s case: RD, PREab and command at DRAM clocks %0d, %0d and %0d",
                      op.name(),
                      events[rd_at].clock,
                      events[preab_at].clock,
                      events[command_at].clock
                      ));
      end
      check_closed(start, events.size() - 1);
    endtask

    // Defined and undefined ops pushed behind a short wait, so that the
    // queue is not empty until the last of them has run
    task undefined_ops();
      int           start;
      int           found;
      int           expected[$];
      epm_phy_cmd_t cmd;
      start = events.size();
      push(FW_WAIT, 0, 0, 0, 200);
      push(FW_MRW, 1, 30, 'hC1, 0);
      push(epm_fw_op_e'(3'd5), 1, 0, 0, 0);
      push(FW_PREAB, 1, 0, 0, 0);
      push(epm_fw_op_e'(3'd7), 0, 0, 0, 0);
      push(FW_MPC, 0, 0, 'h22, 0);
      push(FW_REFAB, 1, 0, 0, 0);
      push(epm_fw_op_e'(3'd6), 1, 0, 0, 0);
      push(FW_MRW, 0, 31, 'hC2, 0);
      wait_idle(8000);
      expect_fwq(0, 1'b1, 1'b0, "after undefined ops");
      env.wait_cycles(20);

      // The defined commands in order, and nothing on the subchannel between
      // the first and the last but precharges
      expected = '{CMD_MRW, CMD_PREAB, CMD_MPC, CMD_REFAB, CMD_MRW};
      found    = 0;
      for (int index = start; index < events.size() && found < expected.size(); index++) begin
        cmd = events[index].cmd;
        if (events[index].sc != SC) continue;
        if (cmd.cmd inside {CMD_MRW, CMD_MPC, CMD_REFAB} ||
            (cmd.cmd == CMD_PREAB && found == 1 && cmd.rank == 1'b1)) begin
          if (int'(cmd.cmd) == expected[found]) begin
            if ((found == 0 && (cmd.rank != 1'b1 || cmd.mr_addr != 8'd30 || cmd.mr_data != 8'hC1)) ||
                (found == 2 && (cmd.rank != 1'b0 || cmd.mr_data != 8'h22)) ||
                (found == 3 && cmd.rank != 1'b1) ||
                (found == 4 && (cmd.rank != 1'b0 || cmd.mr_addr != 8'd31 || cmd.mr_data != 8'hC2))) begin
              epm_log::error($sformatf(
                             "firmware command %0d: %s rank %0d mr 0x%02h data 0x%02h",
                             found,
                             cmd.cmd.name(),
                             cmd.rank,
                             cmd.mr_addr,
                             cmd.mr_data
                             ));
            end
            found++;
          end else begin
            epm_log::error($sformatf(
                           "firmware command %s rank %0d out of order at position %0d",
                           cmd.cmd.name(),
                           cmd.rank,
                           found
                           ));
          end
        end else if (found > 0 && !(cmd.cmd inside {CMD_PRE, CMD_PREAB})) begin
          epm_log::error($sformatf(
                         "%s on subchannel %0d between firmware commands", cmd.cmd.name(), SC));
        end
      end
      if (found != expected.size()) begin
        epm_log::error(
            $sformatf("%0d of %0d defined firmware commands issued in order", found, expected.size()
            ));
      end
      check_closed(start, events.size() - 1);
    endtask

    // A wait, then one push more than the depth, one push to the full queue
    // after OVERFLOW was cleared, all under traffic
    task full_queue();
      longint              wait_pushed;
      longint              first_mrw;
      longint              last_mrw;
      int                  mrws        [$];
      int                  start;
      int                  other;
      int                  count;
      logic         [31:0] status;
      epm_phy_cmd_t        cmd;
      foreach (env.mem_hosts[index]) begin
        for (int number = 0; number < 400; number++) begin
          void'(send(
              mem(
                  index
              ),
              random.chance(
                  40
              ) ? OPC_WRITE : OPC_READ,
              random.chance(
                  20
              ) ? CLASS_LAT : CLASS_BW,
              index == 0 ? bank_line(
                  0, random.range(0, 3), random.range(0, 3), random.range(0, 63)
              ) : own_line(
                  0, random.range(0, 1023))
          ));
        end
      end
      env.wait_cycles(300);
      env.apb.write(REG_INT_STATUS, 32'(1) << IRQ_FWQ);
      start = events.size();
      env.apb.write(fwq_addr(SC, FWQ_DATA_OFS), {4'h0, 12'(LONG_WAIT), 16'h0});
      wait_pushed = dram_now;
      env.apb.write(fwq_addr(SC, FWQ_PUSH_OFS), 32'(FW_WAIT));
      for (int number = 0; number < BATCH; number++) push(FW_MRW, 0, 20 + number, 'hA0 + number, 0);

      // Full: the last push of the batch was dropped, and the queue holds 16
      expect_fwq(FWQ_DEPTH, 1'b0, 1'b1, "after a batch one past the depth");
      env.apb.read(REG_STATUS, status);
      if (status[STATUS_FWQ_IDLE+SC]) epm_log::error("STATUS.FWQ_IDLE set for a full queue");
      env.apb.write(fwq_addr(SC, FWQ_STATUS_OFS), 32'(1) << FWQ_STATUS_OVERRUN);
      expect_fwq(FWQ_DEPTH, 1'b0, 1'b0, "after OVERFLOW was cleared");
      push(FW_MRW, 0, 40, 'hC0, 0);
      expect_fwq(FWQ_DEPTH, 1'b0, 1'b1, "after one more push to the full queue");
      wait_idle(LONG_WAIT + 8000);
      expect_fwq(0, 1'b1, 1'b1, "once idle");
      env.apb.write(fwq_addr(SC, FWQ_STATUS_OFS), 32'(1) << FWQ_STATUS_OVERRUN);
      expect_fwq(0, 1'b1, 1'b0, "once idle and cleared");
      expect_interrupt(IRQ_FWQ, 1'b1, "FWQ after the queue ran empty");
      env.apb.read(REG_STATUS, status);
      if (!status[STATUS_FWQ_IDLE+SC]) epm_log::error("STATUS.FWQ_IDLE clear for an idle queue");

      // The MRWs that were held issued in push order. Whether the running
      // wait takes one of the 16 places is not specified, so 15 or 16 of
      // them may have been held.
      first_mrw = -1;
      last_mrw  = -1;
      for (int index = start; index < events.size(); index++) begin
        cmd = events[index].cmd;
        if (events[index].sc != SC || cmd.cmd != CMD_MRW) continue;
        mrws.push_back(int'(cmd.mr_data));
        if (first_mrw < 0) first_mrw = events[index].clock;
        last_mrw = events[index].clock;
        if (int'(cmd.mr_addr) != int'(cmd.mr_data) - 'hA0 + 20) begin
          epm_log::error($sformatf("MRW data 0x%02h carries mr 0x%02h", cmd.mr_data, cmd.mr_addr));
        end
      end
      epm_log::info($sformatf(
                    "%0d of %0d MRWs pushed behind the wait issued", mrws.size(), BATCH + 1));
      if (mrws.size() != FWQ_DEPTH && mrws.size() != FWQ_DEPTH - 1) begin
        epm_log::error($sformatf(
                       "%0d MRWs issued from a batch of %0d behind a wait, expected 15 or 16",
                       mrws.size(),
                       BATCH
                       ));
      end
      foreach (mrws[index]) begin
        if (mrws[index] != 'hA0 + index) begin
          epm_log::error($sformatf(
                         "MRW %0d carries 0x%02h, expected 0x%02h", index, mrws[index], 'hA0 + index
                         ));
        end
      end
      if (first_mrw >= 0) begin
        if (first_mrw - wait_pushed < longint'(LONG_WAIT * SLOTS)) begin
          epm_log::error($sformatf(
                         "first MRW %0d DRAM clocks after the wait was pushed, wait %0d cycles",
                         first_mrw - wait_pushed,
                         LONG_WAIT
                         ));
        end
        count = host_cmds(SC, wait_pushed + longint'(STOP_CYCLES * SLOTS), last_mrw);
        other = 0;
        for (int sc = 0; sc < SUBCHANNELS; sc++) begin
          if (sc != SC) other += host_cmds(sc, wait_pushed, last_mrw);
        end
        epm_log::info($sformatf(
                      "queue ran for %0d DRAM clocks, %0d host commands on it and %0d on the other subchannels",
                      last_mrw - wait_pushed,
                      count,
                      other
                      ));
        if (count != 0) begin
          epm_log::error(
              $sformatf(
              "%0d host commands on subchannel %0d while its queue was not empty", count, SC));
        end
        if (other == 0) epm_log::error("traffic on the other subchannels stopped");
      end
      check_closed(start, events.size() - 1);
      wait_all();
    endtask

    virtual task run();
      epm_extres_e result;
      use_queues();
      bring_up_early();
      clear_regions(mem(0), '{0, 9});

      // The clears of the other extents would reach the banks of the lone
      // reads below, so those extents are released for the first cases
      for (int index = 1; index < env.mem_hosts.size(); index++) begin
        env.fw.extent_command(EXTCMD_RELEASE, mem(index), own_extent(mem(index)), 1'b0, result);
      end
      start_watch();
      open_row_case(FW_MRW, 0);
      open_row_case(FW_REFAB, 9);
      undefined_ops();

      for (int index = 1; index < env.mem_hosts.size(); index++) begin
        env.fw.extent_command(EXTCMD_ADD, mem(index), own_extent(mem(index)), 1'b0, result);
        clear_regions(mem(index), '{0});
      end
      full_queue();
      stop_watch();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Patrol scrub interval, pause and walk order
  // ==========================================================================

  // Host 0 owns extent 0, so the walker reads region 0 of it line by line
  // from device line 0, and the other extents are released. Refresh is off
  // and SCRUB_RATE raises every waiting scrub request above the background
  // clear, so the RD of a scrub read follows its hand-off to admission by a
  // constant delay except where a zero write of the clear is in its way.
  // The hand-off that follows an enable after a core reset or a long pause
  // comes a fixed number of cycles after the enable, so the RDs of those
  // two cases must follow their enables equally closely.
  class epm_test_scrub_interval extends epm_maint_test;
    localparam int INTERVAL = 400;
    localparam int LONG_INTERVAL = 1000;
    // Spread of the hand-off to RD delay that a zero write of the clear on
    // the same subchannel can add (bus turnaround and tWTR)
    localparam int JITTER = 16;
    localparam int COUNTED = 20;
    // Past the reset write age cap of 1,024 cycles
    localparam int WRITES_DRAINED = 1500;

    function new(input epm_env env);
      super.new(env);
      env.setup.refresh.enable = 1'b0;
    endfunction

    task set_scrub(input bit enable, input int interval);
      env.apb.write(REG_SCRUB_CTRL, {24'(interval), 7'h0, enable});
    endtask

    // Scrub RDs of the log, as device lines with their clocks
    function void scrub_reads(input int from, ref epm_dline_t lines[$], ref longint clocks[$]);
      lines.delete();
      clocks.delete();
      for (int index = from; index < events.size(); index++) begin
        if (events[index].cmd.cmd != CMD_RD) continue;
        lines.push_back(epm_test_scrub::dline_of(events[index].sc, events[index].cmd));
        clocks.push_back(events[index].clock);
      end
    endfunction

    task wait_reads(input int from, input int count, input int limit, ref epm_dline_t lines[$],
                    ref longint clocks[$]);
      int waited;
      waited = 0;
      do begin
        env.wait_cycles(1);
        waited++;
        scrub_reads(from, lines, clocks);
      end while (lines.size() < count && waited < limit);
      if (lines.size() < count) begin
        epm_log::error($sformatf(
                       "%0d scrub reads within %0d cycles, expected %0d", lines.size(), limit, count
                       ));
      end
    endtask

    function void expect_gap(input longint first, input longint second, input int cycles,
                             input string what);
      longint gap;
      gap = (second - first) / SLOTS;
      epm_log::info($sformatf("%s: %0d cycles between scrub RDs, expected %0d", what, gap, cycles));
      if (gap < longint'(cycles - JITTER) || gap > longint'(cycles + JITTER)) begin
        epm_log::error(
            $sformatf(
            "%s: %0d cycles between scrub RDs, expected %0d +- %0d", what, gap, cycles, JITTER));
      end
    endfunction

    function void expect_next(input epm_dline_t previous, input epm_dline_t line,
                              input string what);
      if (line != previous + 1) begin
        epm_log::error($sformatf(
                       "%s: scrub read %s after %s, expected the next line",
                       what,
                       dline_text(
                           line
                       ),
                       dline_text(
                           previous
                       )
                       ));
      end
    endfunction

    virtual task run();
      epm_dline_t lines      [$];
      longint     clocks     [$];
      epm_dline_t last;
      longint     last_clock;
      longint     enabled;
      longint     first_delay;
      int         start;
      int         counts     [2];
      use_queues();
      first_delay = 0;
      env.setup.host[mem(0)].set_range(0, UNIT_OWN, 1, 0);
      env.setup.host[mem(0)].set_range(4, UNIT_OWN, 1, 0);
      env.setup.host[mem(0)].extents.delete();
      env.setup.host[mem(0)].extents.push_back(0);
      env.bring_up();
      for (int index = 1; index < env.mem_hosts.size(); index++) begin
        command(EXTCMD_RELEASE, mem(index), own_extent(mem(index)), 1'b0);
      end
      clear_regions(mem(0), '{0});
      wait_all();

      // Zero writes of region 0 still queued have passed the write age cap
      // and issued before the walker starts
      env.wait_cycles(WRITES_DRAINED);
      start_watch();
      env.apb.write(REG_SCRUB_RATE, 32'd1024);

      // ---- First enable since the core reset, then a steady rate ----
      start = events.size();
      enabled = dram_now;
      set_scrub(1'b1, INTERVAL);
      wait_reads(start, COUNTED + 1, (COUNTED + 2) * INTERVAL, lines, clocks);
      if (lines.size() > COUNTED) begin
        if (lines[0] != '0)
          epm_log::error({"first scrub read at ", dline_text(lines[0]), ", expected device line 0"
                         });
        first_delay = clocks[0] - enabled;
        epm_log::info($sformatf(
                      "first scrub RD %0d DRAM clocks after the first enable", first_delay));
        for (int index = 1; index <= COUNTED; index++) begin
          expect_next(lines[index-1], lines[index], $sformatf("read %0d", index));
          expect_gap(clocks[index-1], clocks[index], INTERVAL, $sformatf("read %0d", index));
        end
        epm_log::info($sformatf(
                      "%0d scrub reads in %0d cycles at INTERVAL %0d",
                      COUNTED,
                      (clocks[COUNTED] - clocks[0]) / SLOTS,
                      INTERVAL
                      ));
      end

      // ---- Pause longer than the interval: the walker keeps its place and
      // starts in the cycle after the enable ----
      set_scrub(1'b0, INTERVAL);
      env.wait_cycles(3 * INTERVAL);
      scrub_reads(start, lines, clocks);
      last = lines[$];
      start = events.size();
      enabled = dram_now;
      set_scrub(1'b1, INTERVAL);
      wait_reads(start, 2, 3 * INTERVAL, lines, clocks);
      if (lines.size() >= 2) begin
        expect_next(last, lines[0], "after a long pause");
        expect_next(lines[0], lines[1], "after a long pause");
        epm_log::info($sformatf(
                      "first scrub RD %0d DRAM clocks after an enable that followed a long pause",
                      clocks[0] - enabled));
        if (clocks[0] - enabled < first_delay - longint'(JITTER * SLOTS) ||
            clocks[0] - enabled > first_delay + longint'(JITTER * SLOTS)) begin
          epm_log::error($sformatf(
                         "first scrub RD %0d DRAM clocks after an enable that followed a long pause, %0d after the first enable",
                         clocks[0] - enabled, first_delay));
        end
        expect_gap(clocks[0], clocks[1], INTERVAL, "after a long pause");
      end

      // ---- Pause shorter than the interval: the cycles of the pause count,
      // so the next read keeps the interval ----
      last       = lines[$];
      last_clock = clocks[$];
      start      = events.size();
      env.wait_cycles(INTERVAL / 4);
      set_scrub(1'b0, INTERVAL);
      env.wait_cycles(INTERVAL / 4);
      set_scrub(1'b1, INTERVAL);
      wait_reads(start, 1, 2 * INTERVAL, lines, clocks);
      if (lines.size() >= 1) begin
        expect_next(last, lines[0], "after a short pause");
        expect_gap(last_clock, clocks[0], INTERVAL, "across a short pause");
      end

      // ---- A new INTERVAL applies to the read under way ----
      last       = lines[$];
      last_clock = clocks[$];
      start      = events.size();
      set_scrub(1'b1, LONG_INTERVAL);
      wait_reads(start, 2, 3 * LONG_INTERVAL, lines, clocks);
      if (lines.size() >= 2) begin
        expect_next(last, lines[0], "after INTERVAL grew");
        expect_gap(last_clock, clocks[0], LONG_INTERVAL, "after INTERVAL grew");
        expect_gap(clocks[0], clocks[1], LONG_INTERVAL, "at the long INTERVAL");
      end

      // ---- A shorter INTERVAL than the cycles already counted ends the
      // interval two cycles after the write, two cycles sooner than an
      // enable hands over its read ----
      last       = lines[$];
      last_clock = clocks[$];
      while (dram_now < last_clock + longint'(LONG_INTERVAL / 2 * SLOTS)) env.wait_cycles(1);
      start   = events.size();
      enabled = dram_now;
      set_scrub(1'b1, INTERVAL / 4);
      wait_reads(start, 1, LONG_INTERVAL, lines, clocks);
      if (lines.size() >= 1) begin
        expect_next(last, lines[0], "after INTERVAL shrank");
        epm_log::info($sformatf("scrub RD %0d DRAM clocks after the write that shrank INTERVAL",
                                clocks[0] - enabled));
        if (clocks[0] - enabled < first_delay - longint'((2 + JITTER) * SLOTS) ||
            clocks[0] - enabled > first_delay - longint'((2 - JITTER) * SLOTS)) begin
          epm_log::error($sformatf(
                         "scrub RD %0d DRAM clocks after the write that shrank INTERVAL, expected two cycles less than the %0d after an enable",
                         clocks[0] - enabled, first_delay));
        end
      end

      // ---- INTERVAL 0 acts as 1 ----
      for (int round = 0; round < 2; round++) begin
        set_scrub(1'b0, round);
        env.wait_cycles(LONG_INTERVAL);
        start = events.size();
        set_scrub(1'b1, round);
        env.wait_cycles(2 * LONG_INTERVAL);
        set_scrub(1'b0, round);
        scrub_reads(start, lines, clocks);
        counts[round] = lines.size();
        for (int index = 1; index < lines.size(); index++) begin
          expect_next(lines[index-1], lines[index], $sformatf("INTERVAL %0d", round));
        end
      end
      epm_log::info($sformatf(
                    "%0d scrub reads at INTERVAL 0 and %0d at INTERVAL 1 in %0d cycles",
                    counts[0],
                    counts[1],
                    2 * LONG_INTERVAL
                    ));
      if (counts[1] < 2 * LONG_INTERVAL / INTERVAL || counts[0] < counts[1] - 1 ||
          counts[0] > counts[1] + 1) begin
        epm_log::error($sformatf(
                       "%0d scrub reads at INTERVAL 0 and %0d at INTERVAL 1, expected the same rate",
                       counts[0],
                       counts[1]
                       ));
      end
      stop_watch();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Histogram read while its lane streams samples
  // ==========================================================================

  // Firmware waits hold all four subchannels while one host queues as many
  // reads of open rows as the tracker takes. Released together, they return
  // faster than the host port drains them, so the lane sends a latency
  // sample in nearly every core cycle while software reads the lane's bins
  // back to back. Every read answered after the clear must be counted.
  class epm_test_hist_stream extends epm_maint_test;
    localparam int SHIFT = 4;
    localparam int ROUNDS = 4;
    localparam int READS = 112;
    localparam int HOLD = 700;
    // Host cycles with a response in each, in a row, that show the lane
    // streaming at the port's full rate
    localparam int STREAM_WANTED = 48;
    // Time from the host port into the core and from the core back, in core
    // cycles, that a host-side latency may exceed the histogram's
    localparam real CROSSING_MAX = 24.0;

    int host;
    int lane;

    function new(input epm_env env);
      super.new(env);
      env.setup.refresh.enable = 1'b0;
    endfunction

    static function int bin_of(input real cycles);
      int bin;
      if (cycles < 0.0) return 0;
      bin = int'($floor(cycles)) >> SHIFT;
      return bin > BINS - 1 ? BINS - 1 : bin;
    endfunction

    task hold_all(input int cycles);
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        env.apb.write(fwq_addr(sc, FWQ_DATA_OFS), {4'h0, 12'(cycles), 16'h0});
        env.apb.write(fwq_addr(sc, FWQ_PUSH_OFS), 32'(FW_WAIT));
        env.apb.write(fwq_addr(sc, FWQ_DATA_OFS), {4'h0, 12'd1, 16'h0});
        env.apb.write(fwq_addr(sc, FWQ_PUSH_OFS), 32'(FW_WAIT));
      end
    endtask

    // Longest run of host cycles each with a response of the host
    function int longest_stream();
      realtime answered[$];
      int      run;
      answered.delete();
      foreach (env.sb.lat_samples[index]) begin
        if (env.sb.lat_samples[index].host == host) begin
          answered.push_back(env.sb.lat_samples[index].answered);
        end
      end
      answered.sort();
      longest_stream = answered.size() != 0 ? 1 : 0;
      run = 1;
      for (int index = 1; index < answered.size(); index++) begin
        if (answered[index] - answered[index-1] < 1.5 * HOST_PERIOD_PS) run++;
        else run = 1;
        if (run > longest_stream) longest_stream = run;
      end
    endfunction

    virtual task run();
      epm_host_req        reads[$];
      int                 counts[BINS];
      int                 total;
      int                 low;
      int                 high;
      int                 seen;
      int                 polls;
      int                 stream;
      real                cycles;
      logic        [31:0] data;
      use_queues();
      host = mem(0);
      lane = env.direct ? host : env.lane_of(host);

      // One host with the read limit to fill the tracker. In the switched
      // build it also takes half of the port's 64 credits, and the limits
      // of all hosts stay within 256.
      env.setup.host[host].qos.read_limit = 9'd128;
      if (env.switched) begin
        for (int other = 0; other < env.hosts; other++) begin
          env.setup.host[other].qos.credits_lat = 6'd1;
          env.setup.host[other].qos.credits_bw  = other == host ? 6'd32 : 6'd1;
          if (other != host) env.setup.host[other].qos.read_limit = 9'd8;
        end
        env.agent_of(host).host_rsp_slots[host] = 64;
      end
      for (int port = 0; port < env.ports; port++) env.agents[port].knobs.rsp_slots = 32;
      env.bring_up();
      clear_regions(host, '{0});
      wait_all();

      env.apb.write(REG_HIST_CTRL, 32'(SHIFT));
      env.apb.write(REG_HIST_CLEAR, 32'h1);
      env.wait_cycles((env.switched ? MAX_HOSTS * BINS : BINS) + 8);
      env.sb.keep_samples = 1'b1;

      // Each round queues its reads behind the held subchannels, then reads
      // the bins until every read is answered
      polls = 0;
      for (int round = 0; round < ROUNDS; round++) begin
        hold_all(HOLD);
        reads.delete();
        for (int index = 0; index < READS; index++) begin
          reads.push_back(send(host, OPC_READ, CLASS_BW, own_line(0, (round * READS + index) % 1024)));
        end
        fork
          begin
            foreach (reads[index]) wait_answer(reads[index], 4 * HOLD + 20000);
          end
          begin
            int bin;
            bin = 0;
            while (reads[$].port < 0 || req_item(reads[$]) != null) begin
              env.apb.read(bin_addr(lane, host, bin), data);
              bin = (bin + 1) % BINS;
              polls++;
            end
          end
        join
      end
      env.wait_quiet();
      env.wait_cycles(200);

      // Every answered read counted once, each in its bin or up to the
      // crossing time lower
      for (int bin = 0; bin < BINS; bin++) begin
        env.apb.read(bin_addr(lane, host, bin), data);
        counts[bin] = int'(data);
      end
      seen = 0;
      foreach (env.sb.lat_samples[index]) if (env.sb.lat_samples[index].host == host) seen++;
      total = 0;
      foreach (counts[bin]) total += counts[bin];
      stream = longest_stream();
      epm_log::info($sformatf("lane %0d host %0d: %0d reads answered, %0d counted, %0d bin reads during the streams, longest run of responses %0d host cycles: %p",
                              lane, host, seen, total, polls, stream, counts));
      if (seen != ROUNDS * READS) begin
        epm_log::error($sformatf("%0d reads answered, expected %0d", seen, ROUNDS * READS));
      end
      if (total != seen) begin
        epm_log::error($sformatf("lane %0d host %0d histogram holds %0d reads, %0d were answered",
                                 lane, host, total, seen));
      end
      for (int boundary = 1; boundary < BINS; boundary++) begin
        low   = 0;
        high  = 0;
        total = 0;
        for (int bin = 0; bin < boundary; bin++) total += counts[bin];
        foreach (env.sb.lat_samples[index]) begin
          if (env.sb.lat_samples[index].host != host) continue;
          cycles = (env.sb.lat_samples[index].answered - env.sb.lat_samples[index].sent) /
              CORE_PERIOD_PS;
          if (bin_of(cycles) < boundary) low++;
          if (bin_of(cycles - CROSSING_MAX) < boundary) high++;
        end
        if (total < low || total > high) begin
          epm_log::error($sformatf("%0d reads below bin %0d, the host-side latencies allow %0d to %0d",
                                   total, boundary, low, high));
        end
      end
      if (stream < STREAM_WANTED) begin
        epm_log::error($sformatf("longest run of responses %0d host cycles, the stream needs %0d",
                                 stream, STREAM_WANTED));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_errlog_syndrome errlog_syndrome;
    epm_test_errlog_saturate errlog_saturate;
    epm_test_fwq_queue       fwq_queue;
    epm_test_scrub_interval  scrub_interval;
    epm_test_hist_stream     hist_stream;
    case (name)
      "errlog_syndrome": begin
        errlog_syndrome = new(env);
        return errlog_syndrome;
      end
      "errlog_saturate": begin
        errlog_saturate = new(env);
        return errlog_saturate;
      end
      "fwq_queue": begin
        fwq_queue = new(env);
        return fwq_queue;
      end
      "scrub_interval": begin
        scrub_interval = new(env);
        return scrub_interval;
      end
      "hist_stream": begin
        hist_stream = new(env);
        return hist_stream;
      end
      default: return null;
    endcase
  endfunction

endpackage
