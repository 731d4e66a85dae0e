// ============================================================================
// epm_tests_pkg.sv  Basic top-level tests of both builds
// ============================================================================

package epm_tests_pkg;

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

  // ==========================================================================
  // Registers: reset values, access types and decoding
  // ==========================================================================

  class epm_test_regs extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    local task expect_slverr(input bit write, input epm_apb_addr_t addr);
      logic [31:0] data;
      bit          slverr;
      env.apb.transfer(write, addr, 32'hFFFF_FFFF, data, slverr);
      @(env.apb_vif.cb);
      if (!slverr) epm_log::error($sformatf("no PSLVERR for %s of 0x%04h", write ? "write" : "read",
                                            addr));
      if (!write && data != 0) epm_log::error($sformatf("unmapped 0x%04h read 0x%08h", addr, data));
    endtask

    // A listed register answers without PSLVERR whatever its access type
    local task expect_no_slverr(input epm_apb_addr_t addr, input string what);
      logic [31:0] data;
      bit          slverr;
      env.apb.transfer(1'b1, addr, 32'hFFFF_FFFF, data, slverr);
      @(env.apb_vif.cb);
      if (slverr) epm_log::error($sformatf("write to %s (0x%04h) got PSLVERR, kept for unlisted addresses",
                                           what, addr));
    endtask

    local task expect_interrupt_bit(input int cause, input bit expected);
      logic [31:0] status;
      env.apb.read(REG_INT_STATUS, status);
      if (status[cause] != expected) begin
        epm_log::error($sformatf("INT_STATUS bit %0d is %0d, expected %0d", cause, status[cause],
                                 expected));
      end
    endtask

    virtual task run();
      logic [31:0] data;
      epm_extres_e result;
      env.power_on();
      env.apb.expect_read(REG_ID, '1, EPM_ID_VALUE, "ID");

      // Reset values
      env.apb.expect_read(REG_CTRL, '1, 32'h0, "CTRL");
      env.apb.expect_read(REG_STATUS, 32'h0000_FF01, 32'h0000_0F00, "STATUS");
      env.apb.expect_read(REG_HOSTS, '1, 32'(env.hosts), "HOSTS");
      env.apb.expect_read(REG_TIM0, '1, {RST_T_RC, RST_T_RAS, RST_T_RP, RST_T_RCD}, "TIM0");
      env.apb.expect_read(REG_TIM1, '1, {RST_T_RTP, RST_T_FAW, RST_T_RRD_L, RST_T_RRD_S}, "TIM1");
      env.apb.expect_read(REG_TIM2, '1, {RST_T_WR, RST_T_CCD_L_WR, RST_T_CCD_L, RST_T_CCD_S},
                          "TIM2");
      env.apb.expect_read(REG_TIM3, '1, {RST_T_RTRS, RST_T_RTW, RST_T_WTR_L, RST_T_WTR_S}, "TIM3");
      env.apb.expect_read(REG_TIM4, '1, {8'h0, RST_T_REFSBRD, RST_CWL, RST_CL}, "TIM4");
      env.apb.expect_read(REG_TIM5, '1, {4'h0, RST_T_RFCSB, 4'h0, RST_T_RFC}, "TIM5");
      env.apb.expect_read(REG_PHYLAT, '1, {16'h0, RST_WR_LAT, RST_RD_LAT}, "PHYLAT");
      env.apb.expect_read(REG_REFCTL, '1, {6'h0, 2'b11, 4'h0, RST_POSTPONE, RST_T_REFI}, "REFCTL");
      env.apb.expect_read(REG_SCHED0, '1, {18'h0, RST_WR_LOW, 2'h0, RST_WR_HIGH}, "SCHED0");
      env.apb.expect_read(REG_SCHED1, '1, {4'h0, RST_WR_AGE_CAP, 4'h0, RST_RD_AGE_CAP}, "SCHED1");
      env.apb.expect_read(REG_PAGE, '1, {15'h0, 1'b1, RST_PAGE_MAX, RST_PAGE_MIN}, "PAGE");
      env.apb.expect_read(REG_QOS_RSV, '1, {19'h0, RST_RSV_WRITE, 3'h0, RST_RSV_READ}, "QOS_RSV");
      env.apb.expect_read(REG_EXT_STATUS, '1, 32'h0, "EXT_STATUS");
      env.apb.expect_read(REG_SCRUB_CTRL, '1, {RST_SCRUB_INTERVAL, 8'h0}, "SCRUB_CTRL");
      env.apb.expect_read(REG_INT_STATUS, '1, 32'h0, "INT_STATUS");
      env.apb.expect_read(REG_INT_MASK, '1, 32'h0, "INT_MASK");
      env.apb.expect_read(REG_CLEAR_RATE, '1, 32'(RST_CLEAR_RATE), "CLEAR_RATE");
      env.apb.expect_read(REG_SCRUB_RATE, '1, 32'h0, "SCRUB_RATE");
      env.apb.expect_read(REG_HIST_CTRL, '1, 32'(RST_HIST_SHIFT), "HIST_CTRL");
      env.apb.expect_read(REG_EXT_SEL, '1, 32'h0, "EXT_SEL");
      env.apb.expect_read(REG_EXT_INFO, '1, 32'h100, "EXT_INFO of extent 0");
      env.apb.expect_read(REG_TEMP, '1, 32'h0, "TEMP");
      env.apb.expect_read(REG_ERR_CE, '1, 32'h0, "ERR_CE");
      env.apb.expect_read(REG_ERR_MALFORM, '1, 32'h0, "ERR_MALFORM");
      env.apb.expect_read(REG_FIRST_INFO, '1, 32'h0, "FIRST_INFO");
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        env.apb.expect_read(fwq_addr(sc, FWQ_DATA_OFS), '1, 32'h0, "FWQ_DATA");
        env.apb.expect_read(fwq_addr(sc, FWQ_STATUS_OFS), '1, 32'h100, "FWQ_STATUS");
      end
      // Bins are zeroed one per cycle after the reset, 256 cycles in the
      // switched build
      env.wait_cycles(300);
      for (int lane = 0; lane < (env.switched ? SWITCHED_LANES : DIRECT_PORTS); lane++) begin
        for (int host = 0; host < MAX_HOSTS; host += 5) begin
          env.apb.expect_read(bin_addr(lane, host, 0), '1, 32'h0, "histogram bin 0");
          env.apb.expect_read(bin_addr(lane, host, BINS - 1), '1, 32'h0, "histogram bin 15");
        end
      end
      for (int host = 0; host < env.hosts; host++) begin
        env.apb.expect_read(qos_addr(host, QOS_CTRL_OFS), '1, 32'h0, "QOS_CTRL");
        env.apb.expect_read(qos_addr(host, QOS_TOKEN_OFS), '1, {16'd64, 16'd256}, "QOS_TOKEN");
        env.apb.expect_read(qos_addr(host, QOS_LIMIT_OFS), '1, env.switched ? 32'd16 :
                            32'(RST_READ_LIMIT), "QOS_LIMIT");
        env.apb.expect_read(qos_addr(host, QOS_CREDIT_OFS), '1, env.switched ?
                            {18'h0, RST_SW_CREDITS_BW, 2'h0, RST_SW_CREDITS_LAT} :
                            {18'h0, RST_CREDITS_BW, 2'h0, RST_CREDITS_LAT}, "QOS_CREDIT");
        for (int number = 0; number < RANGES; number++) begin
          env.apb.expect_read(range_addr(host, number), '1, 32'h0, "RANGE_BASE");
          env.apb.expect_read(range_addr(host, number) + epm_apb_addr_t'(RANGE_MAP_OFS), '1,
                              32'h0, "RANGE_MAP");
        end
      end
      for (int extent = 0; extent < EXTENTS; extent += 73) begin
        env.fw.check_extent(extent);
      end

      // Read-write and unused bits
      env.apb.write(REG_TIM0, 32'hA5C3_1E77);
      env.apb.expect_read(REG_TIM0, '1, 32'hA5C3_1E77, "TIM0 written");
      env.apb.write(REG_PHYLAT, 32'hFFFF_FFFF);
      env.apb.expect_read(REG_PHYLAT, '1, 32'h0000_FFFF, "PHYLAT unused bits");
      env.apb.write(REG_TIM0, {RST_T_RC, RST_T_RAS, RST_T_RP, RST_T_RCD});
      env.apb.write(REG_PHYLAT, {16'h0, RST_WR_LAT, RST_RD_LAT});

      // Read-only, write-only and shadowed
      expect_no_slverr(REG_ID, "ID");
      env.apb.expect_read(REG_ID, '1, EPM_ID_VALUE, "ID after a write");
      expect_no_slverr(REG_STATUS, "STATUS");
      env.apb.expect_read(REG_STATUS, 32'h0000_FF01, 32'h0000_0F00, "STATUS after a write");
      expect_no_slverr(REG_TEMP, "TEMP");
      env.apb.expect_read(REG_TEMP, '1, 32'h0, "TEMP after a write");
      expect_no_slverr(REG_ERR_UE, "ERR_UE");
      env.apb.expect_read(REG_ERR_UE, '1, 32'h0, "ERR_UE after a write");
      expect_no_slverr(REG_FIRST_INFO, "FIRST_INFO");
      env.apb.expect_read(REG_FIRST_INFO, '1, 32'h0, "FIRST_INFO after a write");
      expect_no_slverr(bin_addr(0, 0, 3), "a histogram bin");
      env.apb.expect_read(bin_addr(0, 0, 3), '1, 32'h0, "histogram bin after a write");
      env.apb.expect_read(REG_EXT_CMD, '1, 32'h0, "EXT_CMD reads zero");
      env.apb.expect_read(REG_ERR_CLEAR, '1, 32'h0, "ERR_CLEAR reads zero");
      env.apb.expect_read(REG_HIST_CLEAR, '1, 32'h0, "HIST_CLEAR reads zero");
      env.apb.expect_read(fwq_addr(0, FWQ_PUSH_OFS), '1, 32'h0, "FWQ_PUSH reads zero");
      env.apb.write(REG_EXT_SEL, 32'hFFFF_FFFF);
      env.apb.expect_read(REG_EXT_SEL, '1, 32'h0000_01FF, "EXT_SEL unused bits");
      env.apb.write(REG_EXT_SEL, 32'd0);
      env.apb.write(REG_HIST_CTRL, 32'hFFFF_FFF5);
      env.apb.expect_read(REG_HIST_CTRL, '1, 32'h5, "HIST_CTRL unused bits");
      env.apb.write(REG_HIST_CTRL, 32'(RST_HIST_SHIFT));
      env.apb.write(qos_addr(env.hosts - 1, QOS_CTRL_OFS), 32'hFFFF_FFFF);
      env.apb.expect_read(qos_addr(env.hosts - 1, QOS_CTRL_OFS), '1, 32'h3, "QOS_CTRL shadow");
      env.apb.write(qos_addr(env.hosts - 1, QOS_CTRL_OFS), 32'h0);
      env.apb.write(REG_HOSTS, 32'h7);
      env.apb.expect_read(REG_HOSTS, '1, env.switched ? 32'h7 : 32'd4, "HOSTS");
      env.apb.write(REG_HOSTS, 32'(env.hosts));
      env.apb.expect_read(REG_COMMIT, '1, 32'h0, "COMMIT reads zero");
      env.apb.write(range_addr(1, 2), 32'h8001_2345);
      env.apb.expect_read(range_addr(1, 2), '1, 32'h8001_2345, "RANGE_BASE shadow");
      env.apb.write(range_addr(1, 2), 32'h0);
      env.apb.write(REG_INT_MASK, 32'hFFFF_FFFF);
      env.apb.expect_read(REG_INT_MASK, '1, 32'h0000_007F, "INT_MASK");
      if (env.apb_vif.irq !== 1'b0) epm_log::error("o_irq set with no status");
      env.apb.write(REG_INT_MASK, 32'h0);

      // Write 1 to clear, raised by an extent command that ends INVALID
      env.fw.extent_command(EXTCMD_RELEASE, 0, 5, 1'b0, result);
      expect_interrupt_bit(IRQ_EXTENT, 1'b1);
      env.apb.write(REG_INT_MASK, 32'(1 << IRQ_EXTENT));
      env.wait_cycles(2);
      if (env.apb_vif.irq !== 1'b1) epm_log::error("o_irq low with EXTENT status and mask set");
      env.apb.write(REG_INT_STATUS, ~32'(1 << IRQ_EXTENT));
      expect_interrupt_bit(IRQ_EXTENT, 1'b1);
      env.apb.write(REG_INT_STATUS, 32'(1 << IRQ_EXTENT));
      expect_interrupt_bit(IRQ_EXTENT, 1'b0);
      env.wait_cycles(2);
      if (env.apb_vif.irq !== 1'b0) epm_log::error("o_irq high after EXTENT status was cleared");
      env.apb.write(REG_INT_MASK, 32'h0);

      // Unmapped addresses, including QoS of hosts past the direct build
      expect_slverr(1'b0, 16'h0014);
      expect_slverr(1'b1, 16'h0014);
      expect_slverr(1'b0, 16'h0FFC);
      if (!env.switched) begin
        expect_slverr(1'b0, qos_addr(4, QOS_CTRL_OFS));
        expect_slverr(1'b0, range_addr(4, 0));
      end
      expect_slverr(1'b0, REG_FWQ_BASE + epm_apb_addr_t'(FWQ_STRIDE * SUBCHANNELS));
      expect_slverr(1'b0, REG_EXT_INFO + 16'h4);
      expect_slverr(1'b0, bin_addr(env.switched ? SWITCHED_LANES : DIRECT_PORTS, 0, 0));
      expect_slverr(1'b0, REG_HIST_CLEAR + 16'h4);
      expect_slverr(1'b0, 16'hFFFC);
      env.apb.read(REG_ID, data);
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Smoke: one write and two reads per port
  // ==========================================================================

  class epm_test_smoke extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      use_queues();
      env.bring_up();
      foreach (env.mem_hosts[index]) begin
        void'(send(mem(index), OPC_WRITE, CLASS_BW, own_line(0, 5 + index)));
        void'(send(mem(index), OPC_READ, CLASS_BW, own_line(0, 5 + index)));
        void'(send(mem(index), OPC_READ, CLASS_LAT, own_line(1, 9)));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Opcodes: every opcode value on both classes
  // ==========================================================================

  class epm_test_opcodes extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      int malformed;
      use_queues();
      env.bring_up();
      malformed = 0;
      for (int cls = 0; cls < 2; cls++) begin
        for (int opcode = 0; opcode < 8; opcode++) begin
          void'(send(mem(cls), 3'(opcode), epm_class_e'(cls), own_line(0, 16 * cls + opcode)));
          if (opcode != OPC_READ && opcode != OPC_WRITE) malformed++;
        end
      end
      env.wait_quiet();
      expect_counter(REG_ERR_MALFORM, malformed, "MALFORMED");
      expect_counter(REG_ERR_ACCESS, 0, "ACCESS");
      expect_interrupt(3, 1'b1, "MALFORM");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Malformed messages
  // ==========================================================================

  class epm_test_malformed extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req   first;
      epm_host_req   copy;
      epm_host_agent agent;
      int            lane;
      int            malformed;
      use_queues();
      env.setup.host[mem(3)].qos.lat_enable = 1'b0;
      env.agent_of(mem(2)).host_rsp_slots[mem(2)] = 0;
      env.bring_up();
      malformed = 0;

      // Undefined opcodes
      void'(send(mem(0), 3'd0, CLASS_BW, own_line(0, 1)));
      void'(send(mem(0), 3'd7, CLASS_LAT, own_line(0, 2)));
      malformed += 2;

      // Latency class from a host without LAT_ENABLE
      void'(send(mem(3), OPC_READ, CLASS_LAT, own_line(0, 3)));
      void'(send(mem(3), OPC_WRITE, CLASS_LAT, own_line(0, 4)));
      void'(send(mem(3), OPC_READ, CLASS_BW, own_line(0, 3)));
      malformed += 2;

      // Tag in flight: the first read cannot be answered while its host
      // grants no response credit, so its tag is certainly in flight.
      first     = send(mem(2), OPC_READ, CLASS_BW, own_line(0, 6));
      first.tag = 9;
      env.wait_cycles(200);
      copy      = send(mem(2), OPC_WRITE, CLASS_BW, own_line(0, 7));
      copy.tag  = 9;
      malformed++;
      env.wait_cycles(200);
      agent = env.agent_of(mem(2));
      lane  = env.lane_of(mem(2));
      agent.rsp_to_grant[lane][mem(2)] = agent.rsp_to_grant[lane][mem(2)] + 4;

      if (env.switched) begin
        // Host ID at or above HOST_COUNT, from a host that still holds the
        // credits it got while the count was higher
        env.wait_quiet();
        env.fw.set_host_count(12);
        void'(send(13, OPC_READ, CLASS_BW, own_line(0, 8)));
        void'(send(12, OPC_WRITE, CLASS_LAT, own_line(0, 8)));
        malformed += 2;

        // Host 11 is below the count but owns no extent
        void'(send(11, OPC_READ, CLASS_BW, own_line(0, 8)));
        env.wait_quiet();
        env.fw.set_host_count(MAX_HOSTS);
      end else begin
        // Host field is ignored in the direct build
        for (int host = 0; host < MAX_HOSTS; host += 5) begin
          first           = send(mem(1), OPC_WRITE, CLASS_BW, own_line(0, 20 + host));
          first.host      = epm_host_t'(host);
          first.keep_host = 1'b1;
        end
      end

      env.wait_quiet();
      expect_counter(REG_ERR_MALFORM, malformed, "MALFORMED");
      expect_counter(REG_ERR_ACCESS, env.switched ? 1 : 0, "ACCESS");
      expect_interrupt(3, 1'b1, "MALFORM");
      expect_interrupt(4, 1'b0, "PROTOCOL");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Access errors
  // ==========================================================================

  class epm_test_access extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_haddr_t  targets[$];
      epm_host_req first;
      logic [31:0] info;
      logic [31:0] address_low;
      logic [31:0] address_high;
      int          errors;
      use_queues();
      env.bring_up();
      errors = 0;

      // The first report alone, to check the capture
      first = send(mem(2), OPC_WRITE, CLASS_BW, haddr_make(UNIT_NONE, 3, 7));
      wait_answer(first);
      errors++;
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_HA_LO, address_low);
      env.apb.read(REG_FIRST_HA_HI, address_high);
      if (!info[0] || info[2:1] != 2'd2 || int'(info[19:16]) != mem(2) ||
          {address_high[9:0], address_low} != first.addr) begin
        epm_log::error($sformatf("first-error capture 0x%08h 0x%03h_%08h, expected access by host %0d at 0x%011h",
                                 info, address_high[9:0], address_low, mem(2), first.addr));
      end

      // Every kind of target, read and written, from every port
      foreach (env.mem_hosts[host]) begin
        targets.delete();
        env.error_targets(mem(host), 2, targets);
        foreach (targets[index]) begin
          void'(send(mem(host), OPC_WRITE, CLASS_BW, targets[index]));
          void'(send(mem(host), OPC_READ, CLASS_LAT, targets[index]));
          errors += 2;
        end
        void'(send(mem(host), OPC_READ, CLASS_BW, own_line(0, 40)));
      end
      env.wait_quiet();
      expect_counter(REG_ERR_ACCESS, errors, "ACCESS");
      expect_interrupt(2, 1'b1, "ACCESS");
      env.apb.read(REG_FIRST_HA_LO, address_low);
      if (address_low != first.addr[31:0]) epm_log::error("first-error capture was overwritten");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Message without a credit
  // ==========================================================================

  class epm_test_credit extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req dropped;
      epm_host_req after;
      use_queues();
      env.setup.host[mem(0)].qos.credits_lat = 0;
      env.bring_up();
      env.wait_cycles(200);
      dropped           = send(mem(0), OPC_WRITE, CLASS_LAT, own_line(0, 50));
      dropped.no_credit = 1'b1;
      dropped.tag       = 33;
      env.wait_cycles(500);
      expect_interrupt(4, 1'b1, "PROTOCOL");

      // The tag was never marked in flight
      after     = send(mem(0), OPC_READ, CLASS_BW, own_line(0, 50));
      after.tag = 33;
      env.wait_quiet();
      expect_counter(REG_ERR_MALFORM, 0, "MALFORMED");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // ECC: single- and double-bit errors through the DRAM model
  // ==========================================================================

  class epm_test_ecc extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req    writes[3];
      epm_dline_t     lines [3];
      epm_dram_addr_t dram;
      logic [31:0]    info;
      logic [31:0]    row_col;
      use_queues();
      env.bring_up();
      for (int index = 0; index < 3; index++) begin
        writes[index] = send(mem(0), OPC_WRITE, CLASS_BW, own_line(0, 64 * index + 3));
        lines[index]  = dline_make(epm_extent_id_t'(own_extent(mem(0))), writes[index].addr);
      end
      env.wait_quiet();
      for (int index = 0; index < 3; index++) wait_landed(lines[index], writes[index].data);

      // Data bit, check bit, and two bits of one beat
      env.backdoor.flip(int'(dline_sc(lines[0])), dline_dram(lines[0]), 3, 40'h00_0001_0000);
      env.backdoor.flip(int'(dline_sc(lines[1])), dline_dram(lines[1]), 15, 40'h08_0000_0000);
      env.backdoor.flip(int'(dline_sc(lines[2])), dline_dram(lines[2]), 0, 40'h00_8000_0001);
      env.sb.poisoned[lines[2]]  = 1'b1;
      env.sb.corrupted[lines[0]] = 1'b1;
      env.sb.corrupted[lines[1]] = 1'b1;

      wait_answer(send(mem(0), OPC_READ, CLASS_BW, writes[0].addr));
      expect_counter(REG_ERR_CE, 1, "CE");
      wait_answer(send(mem(0), OPC_READ, CLASS_LAT, writes[1].addr));
      expect_counter(REG_ERR_CE, 2, "CE");
      wait_answer(send(mem(0), OPC_READ, CLASS_BW, writes[2].addr));
      expect_counter(REG_ERR_UE, 1, "UE");
      expect_counter(REG_ERR_CE, 2, "CE");
      expect_interrupt(0, 1'b1, "CE");
      expect_interrupt(1, 1'b1, "UE");

      // Capture holds the first report: the CE of line 0
      dram = dline_dram(lines[0]);
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_RC, row_col);
      if (!info[0] || info[2:1] != 2'd0 || info[3] || info[5:4] != dline_sc(lines[0]) ||
          info[6] != dram.rank || info[10:8] != dram.bg || info[13:12] != dram.bank ||
          row_col[16:0] != dram.row || row_col[29:24] != dram.col) begin
        epm_log::error($sformatf("first-error capture 0x%08h 0x%08h, expected CE at %s", info,
                                 row_col, dline_text(lines[0])));
      end
      if (env.sb.poison_seen != 1) epm_log::error("uncorrectable read was not checked");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Same-line sequences
  // ==========================================================================

  class epm_test_same_line extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    // Sequence on one line, all sent back to back on one stream unless the
    // second class is used
    local function void sequence_on(input int host, input epm_haddr_t addr, input string kinds,
                                    input epm_class_e second);
      for (int step = 0; step < kinds.len(); step++) begin
        void'(send(host, kinds[step] == "W" ? OPC_WRITE : OPC_READ, step % 2 ? second : CLASS_BW,
                   addr));
      end
    endfunction

    virtual task run();
      epm_haddr_t lines[$];
      use_queues();
      env.bring_up();
      foreach (env.mem_hosts[index]) begin
        sequence_on(mem(index), own_line(0, 1), "WR", CLASS_BW);
        sequence_on(mem(index), own_line(0, 2), "WWR", CLASS_BW);
        sequence_on(mem(index), own_line(0, 3), "RW", CLASS_BW);
        sequence_on(mem(index), own_line(0, 4), "WRWR", CLASS_BW);
        sequence_on(mem(index), own_line(0, 5), "WRWRWR", CLASS_LAT);
        sequence_on(mem(index), own_line(1, 1), "WWWWRRRR", CLASS_LAT);
      end
      env.wait_quiet();

      // Reads after the completion, then after the writes have drained
      foreach (env.mem_hosts[index]) begin
        for (int line = 1; line <= 5; line++) void'(send(mem(index), OPC_READ, CLASS_LAT,
                                                          own_line(0, line)));
      end
      env.wait_quiet();
      env.wait_cycles(3000);
      foreach (env.mem_hosts[index]) begin
        for (int line = 1; line <= 5; line++) void'(send(mem(index), OPC_READ, CLASS_BW,
                                                          own_line(0, line)));
      end

      // Reads hitting buffered writes at the drain watermark: more writes to
      // one subchannel than WR_HIGH, then a read of each
      for (int index = 0; index < 32; index++) lines.push_back(own_line(2, 16 * index + 4 * 0));
      foreach (lines[index]) void'(send(mem(1), OPC_WRITE, CLASS_BW, lines[index]));
      foreach (lines[index]) void'(send(mem(1), OPC_READ, CLASS_LAT, lines[index]));
      foreach (lines[index]) void'(send(mem(1), OPC_READ, CLASS_BW, lines[index]));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // First access after each reset
  // ==========================================================================

  class epm_test_first_access extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    local task check_first_send(input int port, input string after);
      if (!env.agents[port].first_access_prompt()) begin
        epm_log::error($sformatf("port %0d: first request after %s not sent with the first credit",
                                 port, after));
      end
    endtask

    virtual task run();
      int port;
      use_queues();

      // Power-on: ID in the first cycle after reset, then a request queued
      // for every host before its port becomes ready
      env.ctl.timing     = env.setup.timing;
      env.ctl.refresh    = env.setup.refresh;
      env.ctl.core_rst_n = 1'b0;
      env.ctl.host_rst_n = '0;
      env.ctl.temp_hot   = '0;
      env.apb.idle();
      env.wait_cycles(24);
      for (int index = 0; index < env.ports; index++) env.set_host_reset(index, 1'b1);
      @(env.ctl.core_cb);
      env.ctl.core_rst_n <= 1'b1;
      env.apb.expect_read(REG_ID, 32'hFFFF_FFFF, EPM_ID_VALUE, "ID in the first cycle after reset");
      foreach (env.mem_hosts[index]) begin
        void'(send(mem(index), OPC_WRITE, index % 2 ? CLASS_LAT : CLASS_BW, own_line(0, 1)));
        void'(send(mem(index), OPC_READ, CLASS_BW, own_line(0, 1)));
      end
      env.configure();
      env.wait_ports_ready();
      env.wait_quiet();
      for (int index = 0; index < env.ports; index++) check_first_send(index, "power-on");

      // Host side of one port alone
      port = env.agent_of(mem(2)).port;
      void'(send(mem(2), OPC_READ, CLASS_LAT, own_line(0, 1)));
      void'(send(mem(2), OPC_WRITE, CLASS_BW, own_line(0, 2)));
      env.agents[port].paused = 1'b1;
      env.host_reset(port, 8);
      env.agents[port].paused = 1'b0;
      env.wait_ports_ready();
      env.wait_quiet();
      check_first_send(port, "a host-port reset");
      if (env.agents[port].ready_rises != 2) epm_log::error("the port did not go through its reset");

      // Core alone; the ID read sits in the first cycle after it
      env.core_reset(16);
      foreach (env.mem_hosts[index]) begin
        void'(send(mem(index), OPC_READ, CLASS_BW, own_line(0, 1)));
        void'(send(mem(index), OPC_WRITE, CLASS_LAT, own_line(0, 3)));
      end
      env.configure();
      env.wait_ports_ready();
      env.wait_quiet();
      for (int index = 0; index < env.ports; index++) check_first_send(index, "a core reset");
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Random mixed traffic
  // ==========================================================================

  class epm_test_random extends epm_test;
    epm_traffic_source traffic[DIRECT_PORTS];
    int                requests;

    function new(input epm_env env);
      super.new(env);
      requests = plusarg_int("requests", 3000);
    endfunction

    function void use_traffic();
      epm_haddr_t    targets[$];
      epm_host_agent agent;
      int            port;
      for (port = 0; port < env.ports; port++) begin
        traffic[port] = new(port, requests * env.mem_hosts.size() / env.ports);
        traffic[port].regions      = 1 + random.range(1, 4);
        traffic[port].idle_percent = random.range(0, 40);
        traffic[port].read_percent = random.range(40, 80);
      end
      foreach (env.mem_hosts[index]) begin
        agent = env.agent_of(mem(index));
        port  = agent.port;
        traffic[port].hosts.push_back(mem(index));
        traffic[port].make_hot(mem(index), random.range(4, 32));
        targets.delete();
        env.error_targets(mem(index), 4, targets);
        traffic[port].errors[mem(index)] = targets;
      end
      for (port = 0; port < env.ports; port++) begin
        env.agents[port].source              = traffic[port];
        env.agents[port].knobs.rsp_slots     = random.range(2, 24);
        env.agents[port].knobs.hold_max      = random.range(0, 20);
        env.agents[port].knobs.stall_percent = random.range(0, 3);
        env.agents[port].knobs.stall_max     = random.range(10, 400);
      end
    endfunction

    virtual task run();
      env.bring_up();
      use_traffic();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Resets in mid-traffic
  // ==========================================================================

  class epm_test_reset_core extends epm_test_random;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req   first;
      epm_host_agent agent;
      env.bring_up();
      use_traffic();
      env.wait_cycles(random.range(3000, 6000));
      epm_log::info($sformatf("core reset with %0d requests in flight", env.sb.outstanding));
      env.core_reset(random.range(2, 40));
      foreach (env.mem_hosts[index]) begin
        first      = new(OPC_READ, CLASS_BW, haddr_make(UNIT_OWN, 0, 9));
        first.host = epm_host_t'(mem(index));
        first.lane = env.lane_of(mem(index));
        agent      = env.agent_of(mem(index));
        agent.urgent.push_back(first);
      end
      env.configure();
      env.wait_ports_ready();
      env.wait_cycles(200);
      for (int port = 0; port < env.ports; port++) begin
        if (!env.agents[port].first_access_prompt()) begin
          epm_log::error($sformatf("port %0d: first request after the core reset not sent with the first credit",
                                   port));
        end
      end
      env.finish();
    endtask
  endclass

  class epm_test_reset_host extends epm_test_random;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_host_req   first;
      epm_host_agent agent;
      int            port;
      int            host;
      env.bring_up();
      use_traffic();
      for (int round = 0; round < 3; round++) begin
        env.wait_cycles(random.range(2000, 5000));
        host = mem(random.range(0, env.mem_hosts.size() - 1));
        port = env.agent_of(host).port;
        epm_log::info($sformatf("host-port %0d reset with %0d requests in flight", port,
                                env.sb.outstanding));
        first      = new(OPC_WRITE, CLASS_LAT, haddr_make(UNIT_OWN, 1, 9), random.line());
        first.host = epm_host_t'(host);
        first.lane = env.lane_of(host);
        agent = env.agents[port];
        agent.urgent.push_back(first);
        env.host_reset(port, random.range(1, 20));
        env.wait_ports_ready();
        env.wait_cycles(200);
        if (!env.agents[port].first_access_prompt()) begin
          epm_log::error($sformatf("port %0d: first request after its reset not sent with the first credit",
                                   port));
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Extent release and reassign under traffic
  // ==========================================================================

  class epm_test_extent extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_extres_e result;
      epm_host_req reads[$];
      use_queues();
      env.bring_up();

      // Every clear slot is taken by the four extents being cleared
      env.fw.extent_command(EXTCMD_ADD, mem(0), free_extent(mem(0)), 1'b0, result);
      env.fw.extent_command(EXTCMD_RELEASE, mem(1), own_extent(mem(0)), 1'b0, result);
      env.fw.extent_command(EXTCMD_ADD, mem(0), own_extent(mem(0)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(0)));

      // The first host writes, then releases its extent with reads in flight
      for (int line = 0; line < 16; line++) void'(send(mem(0), OPC_WRITE, CLASS_BW,
                                                       own_line(0, line)));
      env.wait_quiet();
      for (int line = 0; line < 16; line++) reads.push_back(send(mem(0), OPC_READ, CLASS_BW,
                                                                 own_line(0, line)));
      env.wait_cycles(4);
      env.fw.extent_command(EXTCMD_RELEASE, mem(0), own_extent(mem(0)), 1'b0, result);
      env.wait_quiet();
      env.fw.check_extent(own_extent(mem(0)));
      for (int line = 0; line < 4; line++) void'(send(mem(0), OPC_READ, CLASS_LAT,
                                                      own_line(0, line)));
      env.wait_quiet();

      // Reassign the second host's extent to the first with the second's
      // traffic in flight; the first reaches it through its foreign range
      // and reads zeros.
      for (int line = 0; line < 16; line++) void'(send(mem(1), OPC_WRITE, CLASS_BW,
                                                       own_line(0, line)));
      env.wait_quiet();
      for (int line = 0; line < 16; line++) void'(send(mem(1), OPC_READ, CLASS_BW,
                                                       own_line(0, line)));
      env.wait_cycles(6);
      env.fw.extent_command(EXTCMD_REASSIGN, mem(0), own_extent(mem(1)), 1'b0, result);
      env.wait_quiet();
      env.fw.check_extent(own_extent(mem(1)));
      for (int line = 0; line < 16; line++) begin
        void'(send(mem(0), OPC_READ, CLASS_BW, haddr_make(UNIT_FOREIGN, 0, line)));
        void'(send(mem(1), OPC_READ, CLASS_BW, own_line(0, line)));
      end
      env.wait_quiet();

      // The first host takes its old extent back and reads zeros where it
      // wrote
      env.fw.extent_command(EXTCMD_ADD, mem(0), own_extent(mem(0)), 1'b0, result);
      env.fw.check_extent(own_extent(mem(0)));
      for (int line = 0; line < 16; line++) void'(send(mem(0), OPC_READ, CLASS_LAT,
                                                       own_line(0, line)));
      void'(send(mem(0), OPC_WRITE, CLASS_BW, own_line(0, 3)));
      void'(send(mem(0), OPC_READ, CLASS_BW, own_line(0, 3)));
      env.wait_quiet();
      env.fw.extent_command(EXTCMD_ADD, mem(2), free_extent(mem(2)), 1'b0, result);
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
      epm_test_regs         regs;
      epm_test_smoke        smoke;
      epm_test_opcodes      opcodes;
      epm_test_malformed    malformed;
      epm_test_access       access;
      epm_test_credit       credit;
      epm_test_ecc          ecc;
      epm_test_same_line    same_line;
      epm_test_first_access first_access;
      epm_test_random       random;
      epm_test_reset_core   reset_core;
      epm_test_reset_host   reset_host;
      epm_test_extent       extent;
      case (name)
        "regs":         begin regs = new(env);         return regs;         end
        "smoke":        begin smoke = new(env);        return smoke;        end
        "opcodes":      begin opcodes = new(env);      return opcodes;      end
        "malformed":    begin malformed = new(env);    return malformed;    end
        "access":       begin access = new(env);       return access;       end
        "credit":       begin credit = new(env);       return credit;       end
        "ecc":          begin ecc = new(env);          return ecc;          end
        "same_line":    begin same_line = new(env);    return same_line;    end
        "first_access": begin first_access = new(env); return first_access; end
        "random":       begin random = new(env);       return random;       end
        "reset_core":   begin reset_core = new(env);   return reset_core;   end
        "reset_host":   begin reset_host = new(env);   return reset_host;   end
        "extent":       begin extent = new(env);       return extent;       end
        default:        return null;
      endcase
  endfunction

endpackage
