// ============================================================================
// epm_tests_check_pkg.sv  Register field and request credit checks
// ============================================================================

package epm_tests_check_pkg;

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
  // Register table
  // ==========================================================================

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1C
  } epm_access_e;

  // Listed holds the bits of every field of the register. Free holds the
  // listed bits that the sweep may set, the other listed bits of a RW
  // register are written as zero. Known holds the bits whose value after a
  // reset is fixed.
  typedef struct {
    epm_apb_addr_t addr;
    string         name;
    epm_access_e   access;
    logic [31:0]   listed;
    logic [31:0]   free;
    logic [31:0]   reset;
    logic [31:0]   known;
  } epm_reg_desc_t;

  localparam logic [31:0] ALL_BITS = 32'hFFFF_FFFF;

  // APB access-phase cycles, PREADY cycle included
  localparam int WRITE_WAITS = 1;
  localparam int READ_WAITS  = 2;

  function automatic string access_text(input bit write);
    if (write) return "write";
    return "read";
  endfunction

  // ==========================================================================
  // Register fields: bits not listed read zero and ignore writes
  // ==========================================================================

  class epm_test_regs_unlisted extends epm_test;
    epm_reg_desc_t regs[$];
    int            accesses_checked;
    int            wait_errors;

    function new(input epm_env env);
      super.new(env);
      accesses_checked = 0;
      wait_errors      = 0;
    endfunction

    // ========================================================================
    // Table of section 9
    // ========================================================================

    local function void add(input epm_apb_addr_t addr, input string name,
                            input epm_access_e access, input logic [31:0] listed,
                            input logic [31:0] reset, input logic [31:0] free = ALL_BITS,
                            input logic [31:0] known = ALL_BITS);
      epm_reg_desc_t desc;
      desc.addr   = addr;
      desc.name   = name;
      desc.access = access;
      desc.listed = listed;
      desc.free   = free & listed;
      desc.reset  = reset;
      desc.known  = known & listed;
      regs.push_back(desc);
    endfunction

    local function void build_table();
      logic [31:0] hosts_reset;
      logic [31:0] limit_reset;
      logic [31:0] credit_reset;
      regs.delete();

      // Global and timing
      add(REG_ID, "ID", ACCESS_RO, ALL_BITS, EPM_ID_VALUE);
      add(REG_CTRL, "CTRL", ACCESS_RW, 32'h0000_0001, 32'h0, 32'h0);
      add(REG_STATUS, "STATUS", ACCESS_RO, 32'h0000_FFF1, 32'h0000_0F00, ALL_BITS, 32'h0000_FF01);
      add(REG_COMMIT, "COMMIT", ACCESS_WO, 32'h0000_0001, 32'h0);
      hosts_reset = env.switched ? 32'(MAX_HOSTS) : 32'(DIRECT_PORTS);
      if (env.switched) add(REG_HOSTS, "HOSTS", ACCESS_RW, 32'h0000_001F, hosts_reset, 32'h0000_000F);
      else add(REG_HOSTS, "HOSTS", ACCESS_RO, 32'h0000_001F, hosts_reset);
      add(REG_TIM0, "TIM0", ACCESS_RW, ALL_BITS, {RST_T_RC, RST_T_RAS, RST_T_RP, RST_T_RCD});
      add(REG_TIM1, "TIM1", ACCESS_RW, ALL_BITS, {RST_T_RTP, RST_T_FAW, RST_T_RRD_L, RST_T_RRD_S});
      add(REG_TIM2, "TIM2", ACCESS_RW, ALL_BITS, {RST_T_WR, RST_T_CCD_L_WR, RST_T_CCD_L, RST_T_CCD_S});
      add(REG_TIM3, "TIM3", ACCESS_RW, ALL_BITS, {RST_T_RTRS, RST_T_RTW, RST_T_WTR_L, RST_T_WTR_S});
      add(REG_TIM4, "TIM4", ACCESS_RW, 32'h00FF_FFFF, {8'h0, RST_T_REFSBRD, RST_CWL, RST_CL});
      add(REG_TIM5, "TIM5", ACCESS_RW, 32'h0FFF_0FFF, {4'h0, RST_T_RFCSB, 4'h0, RST_T_RFC});
      add(REG_PHYLAT, "PHYLAT", ACCESS_RW, 32'h0000_FFFF, {16'h0, RST_WR_LAT, RST_RD_LAT});
      add(REG_REFCTL, "REFCTL", ACCESS_RW, 32'h030F_FFFF, {6'h0, 2'b11, 4'h0, RST_POSTPONE,
                                                           RST_T_REFI});
      add(REG_SCHED0, "SCHED0", ACCESS_RW, 32'h0000_3F3F, {18'h0, RST_WR_LOW, 2'h0, RST_WR_HIGH});
      add(REG_SCHED1, "SCHED1", ACCESS_RW, 32'h0FFF_0FFF, {4'h0, RST_WR_AGE_CAP, 4'h0,
                                                           RST_RD_AGE_CAP});
      add(REG_PAGE, "PAGE", ACCESS_RW, 32'h0001_FFFF, {15'h0, 1'b1, RST_PAGE_MAX, RST_PAGE_MIN});
      add(REG_TEMP, "TEMP", ACCESS_RO, 32'h0000_0003, 32'h0);

      // QoS, extent, scrub and error
      add(REG_QOS_RSV, "QOS_RSV", ACCESS_RW, 32'h0000_1F1F, {19'h0, RST_RSV_WRITE, 3'h0,
                                                              RST_RSV_READ});
      add(REG_CLEAR_RATE, "CLEAR_RATE", ACCESS_RW, 32'h0000_FFFF, 32'(RST_CLEAR_RATE));
      add(REG_SCRUB_RATE, "SCRUB_RATE", ACCESS_RW, 32'h0000_FFFF, 32'h0);
      add(REG_EXT_STATUS, "EXT_STATUS", ACCESS_RO, 32'h0000_00F1, 32'h0);
      add(REG_EXT_SEL, "EXT_SEL", ACCESS_RW, 32'h0000_01FF, 32'h0);
      add(REG_EXT_INFO, "EXT_INFO", ACCESS_RO, 32'h0000_01F3, 32'h0000_0100);
      add(REG_SCRUB_CTRL, "SCRUB_CTRL", ACCESS_RW, 32'hFFFF_FF01, {RST_SCRUB_INTERVAL, 8'h0},
          32'hFFFF_FF00);
      add(REG_ERR_CE, "ERR_CE", ACCESS_RO, 32'h0000_FFFF, 32'h0);
      add(REG_ERR_UE, "ERR_UE", ACCESS_RO, 32'h0000_FFFF, 32'h0);
      add(REG_ERR_ACCESS, "ERR_ACCESS", ACCESS_RO, 32'h0000_FFFF, 32'h0);
      add(REG_ERR_MALFORM, "ERR_MALFORM", ACCESS_RO, 32'h0000_FFFF, 32'h0);
      add(REG_ERR_CLEAR, "ERR_CLEAR", ACCESS_WO, 32'h0000_003F, 32'h0);
      add(REG_ERR_SCRUB, "ERR_SCRUB", ACCESS_RO, ALL_BITS, 32'h0);
      add(REG_FIRST_INFO, "FIRST_INFO", ACCESS_RO, 32'hFF0F_377F, 32'h0);
      add(REG_FIRST_RC, "FIRST_RC", ACCESS_RO, 32'h3F01_FFFF, 32'h0);
      add(REG_FIRST_HA_LO, "FIRST_HA_LO", ACCESS_RO, ALL_BITS, 32'h0);
      add(REG_FIRST_HA_HI, "FIRST_HA_HI", ACCESS_RO, 32'h0000_03FF, 32'h0);
      add(REG_INT_STATUS, "INT_STATUS", ACCESS_W1C, 32'h0000_007F, 32'h0);
      add(REG_INT_MASK, "INT_MASK", ACCESS_RW, 32'h0000_007F, 32'h0);
      add(REG_HIST_CTRL, "HIST_CTRL", ACCESS_RW, 32'h0000_000F, 32'(RST_HIST_SHIFT));
      add(REG_HIST_CLEAR, "HIST_CLEAR", ACCESS_WO, 32'h0000_0001, 32'h0);

      // Firmware queues; FWQ_PUSH is swept once the block runs
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        add(fwq_addr(sc, FWQ_DATA_OFS), $sformatf("FWQ_DATA[%0d]", sc), ACCESS_RW, 32'h0FFF_FFFF,
            32'h0);
        add(fwq_addr(sc, FWQ_STATUS_OFS), $sformatf("FWQ_STATUS[%0d]", sc), ACCESS_RO,
            32'h0000_031F, 32'h0000_0100);
      end

      // Ranges and QoS of every host of the build
      limit_reset  = env.switched ? 32'(RST_SW_READ_LIMIT) : 32'(RST_READ_LIMIT);
      credit_reset = env.switched ? {18'h0, RST_SW_CREDITS_BW, 2'h0, RST_SW_CREDITS_LAT} :
                                    {18'h0, RST_CREDITS_BW, 2'h0, RST_CREDITS_LAT};
      for (int host = 0; host < env.hosts; host++) begin
        for (int number = 0; number < RANGES; number++) begin
          add(range_addr(host, number), $sformatf("RANGE_BASE[%0d][%0d]", host, number),
              ACCESS_RW, 32'h800F_FFFF, 32'h0);
          add(range_addr(host, number) + epm_apb_addr_t'(RANGE_MAP_OFS),
              $sformatf("RANGE_MAP[%0d][%0d]", host, number), ACCESS_RW, 32'h01FF_03FF, 32'h0);
        end
        add(qos_addr(host, QOS_CTRL_OFS), $sformatf("QOS_CTRL[%0d]", host), ACCESS_RW,
            32'h0000_0003, 32'h0);
        add(qos_addr(host, QOS_TOKEN_OFS), $sformatf("QOS_TOKEN[%0d]", host), ACCESS_RW, ALL_BITS,
            {RST_TOKEN_DEPTH, RST_TOKEN_RATE});
        add(qos_addr(host, QOS_LIMIT_OFS), $sformatf("QOS_LIMIT[%0d]", host), ACCESS_RW,
            32'h0000_01FF, limit_reset);
        add(qos_addr(host, QOS_CREDIT_OFS), $sformatf("QOS_CREDIT[%0d]", host), ACCESS_RW,
            32'h0000_3F3F, credit_reset);
      end
    endfunction

    // ========================================================================
    // Checked accesses
    // ========================================================================

    local function void check_waits(input bit write, input epm_apb_addr_t addr,
                                    input string when);
      int expected;
      expected = write ? WRITE_WAITS : READ_WAITS;
      accesses_checked++;
      if (env.apb.last_waits != expected) begin
        wait_errors++;
        epm_log::error($sformatf("APB %s 0x%04h %s: PREADY in access cycle %0d, expected %0d",
                                 access_text(write), addr, when, env.apb.last_waits,
                                 expected));
      end
    endfunction

    task write_reg(input epm_apb_addr_t addr, input logic [31:0] data, input string when = "");
      env.apb.write(addr, data);
      check_waits(1'b1, addr, when);
    endtask

    task read_reg(input epm_apb_addr_t addr, output logic [31:0] data, input string when = "");
      env.apb.read(addr, data);
      check_waits(1'b0, addr, when);
    endtask

    // Unlisted bits zero, and the listed bits under a mask as expected
    local task expect_reg(input epm_reg_desc_t desc, input logic [31:0] mask,
                          input logic [31:0] expected, input string when);
      bit ok;
      check_reg(desc, mask, expected, when, ok);
    endtask

    local task check_reg(input epm_reg_desc_t desc, input logic [31:0] mask,
                         input logic [31:0] expected, input string when, output bit ok);
      logic [31:0] data;
      read_reg(desc.addr, data, when);
      ok = (data & ~desc.listed) == 0 && (data & mask) == (expected & mask);
      if ((data & ~desc.listed) != 0) begin
        epm_log::error($sformatf("%s (0x%04h) %s: read 0x%08h, bits not listed 0x%08h set",
                                 desc.name, desc.addr, when, data, data & ~desc.listed));
      end
      if ((data & mask) != (expected & mask)) begin
        epm_log::error($sformatf("%s (0x%04h) %s: fields read 0x%08h, expected 0x%08h under 0x%08h",
                                 desc.name, desc.addr, when, data & desc.listed, expected & mask,
                                 mask));
      end
    endtask

    // ========================================================================
    // Sweep with the core disabled
    // ========================================================================

    // A register is reported at its first failing pattern only
    local task sweep(input epm_reg_desc_t desc);
      logic [31:0] patterns[5];
      logic [31:0] value;
      bit          ok;
      patterns = '{ALL_BITS, 32'h0, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'(random.next64())};
      case (desc.access)
        ACCESS_RW: begin
          foreach (patterns[index]) begin
            value = (patterns[index] & desc.free) | ~desc.listed;
            write_reg(desc.addr, value, "written");
            check_reg(desc, desc.listed, value, $sformatf("after writing 0x%08h", value), ok);
            if (!ok) break;
          end
        end
        ACCESS_RO: begin
          foreach (patterns[index]) begin
            write_reg(desc.addr, patterns[index], "written");
            check_reg(desc, desc.known, desc.reset, $sformatf("after writing 0x%08h",
                                                              patterns[index]), ok);
            if (!ok) break;
          end
        end
        ACCESS_W1C: begin
          write_reg(desc.addr, ~desc.listed, "written");
          expect_reg(desc, desc.known, desc.reset, "after writing the unlisted bits");
        end
        ACCESS_WO: begin
          // COMMIT is written with its bit clear, since the shadows hold
          // patterns of the sweep
          value = (desc.addr == REG_COMMIT) ? ~desc.listed : ALL_BITS;
          write_reg(desc.addr, value, "written");
          expect_reg(desc, desc.listed, 32'h0, $sformatf("after writing 0x%08h", value));
        end
        default: ;
      endcase
    endtask

    // Every register as after a core reset, but the one written in the
    // first cycle after it
    local task expect_reset_values(input epm_apb_addr_t skip);
      foreach (regs[index]) begin
        if (regs[index].addr == skip) continue;
        case (regs[index].access)
          ACCESS_WO: expect_reg(regs[index], regs[index].listed, 32'h0, "after a core reset");
          ACCESS_RW: expect_reg(regs[index], regs[index].listed, regs[index].reset,
                                "after a core reset");
          default:   expect_reg(regs[index], regs[index].known, regs[index].reset,
                                "after a core reset");
        endcase
      end
    endtask

    // ========================================================================
    // First access in the first core cycle after a core reset
    // ========================================================================

    // The setup phase is driven in the cycle whose starting edge still saw
    // the reset, so it is sampled at the first edge after the reset ended.
    local task reset_then_access(input bit write, input epm_apb_addr_t addr,
                                 input logic [31:0] wdata, output logic [31:0] rdata);
      bit      slverr;
      realtime released;
      env.core_reset_start();
      env.wait_cycles(16);
      env.wait_ports_down();
      env.sb.core_reset($realtime);
      env.fw.forget_shadows();
      env.ctl.core_rst_n <= 1'b1;
      released = $realtime;
      env.apb.transfer(write, addr, wdata, rdata, slverr);
      @(env.apb_vif.cb);
      check_waits(write, addr, "in the first cycle after a core reset");
      if (slverr) epm_log::error($sformatf("APB %s 0x%04h in the first cycle after a core reset got PSLVERR",
                                           access_text(write), addr));
      epm_log::info($sformatf("APB %s of 0x%04h with its setup phase from the edge of %0t that ended the core reset, PREADY in access cycle %0d",
                              access_text(write), addr, released, env.apb.last_waits));
    endtask

    // ========================================================================
    // Registers whose writes act, with the block running
    // ========================================================================

    // A COMMIT write with bit 0 clear and every other bit set must apply
    // nothing, which shows as a latency-class read still accepted after
    // LAT_ENABLE was cleared in the shadow.
    local task check_commit(input int host);
      epm_host_req read;
      write_reg(qos_addr(host, QOS_CTRL_OFS), 32'h0, "shadow LAT_ENABLE cleared");
      write_reg(REG_COMMIT, ~32'h1, "with COMMIT clear");
      read = send(host, OPC_READ, CLASS_LAT, own_line(0, 77));
      wait_answer(read);
      if (read.rsp_status != STS_OK) begin
        epm_log::error($sformatf("latency-class read after a COMMIT write of 0x%08h answered %s, so the shadow was applied",
                                 ~32'h1, read.rsp_status.name()));
      end
      env.apb.expect_read(REG_COMMIT, ALL_BITS, 32'h0, "COMMIT reads zero");

      // Shadow restored, then applied by a write of every bit
      write_reg(qos_addr(host, QOS_CTRL_OFS), {30'h0, env.fw.shadow_qos[host].cap_mode,
                                               env.fw.shadow_lat[host]}, "shadow restored");
      env.model.commit_begin($realtime);
      write_reg(REG_COMMIT, ALL_BITS, "with every bit set");
      env.model.commit_end($realtime);
      read = send(host, OPC_READ, CLASS_LAT, own_line(0, 78));
      wait_answer(read);
      env.apb.expect_read(REG_COMMIT, ALL_BITS, 32'h0, "COMMIT reads zero");
    endtask

    // An MRW pushed with every unlisted bit of FWQ_DATA and FWQ_PUSH set
    // reaches the PHY with the listed fields only.
    local task check_fwq(input int sc);
      epm_reg_desc_t data_desc;
      epm_reg_desc_t push_desc;
      epm_reg_desc_t status_desc;
      logic [7:0]    mr_addr;
      logic [7:0]    mr_data;
      int            rank;
      int            found;
      epm_phy_cmd_t  cmd;
      mr_addr = 8'(8'h21 + 8'(sc));
      mr_data = 8'(8'hC4 + 8'(sc));
      rank    = sc % RANKS;
      data_desc.addr   = fwq_addr(sc, FWQ_DATA_OFS);
      data_desc.name   = $sformatf("FWQ_DATA[%0d]", sc);
      data_desc.listed = 32'h0FFF_FFFF;
      push_desc.addr   = fwq_addr(sc, FWQ_PUSH_OFS);
      push_desc.name   = $sformatf("FWQ_PUSH[%0d]", sc);
      push_desc.listed = 32'h0000_0017;
      status_desc.addr   = fwq_addr(sc, FWQ_STATUS_OFS);
      status_desc.name   = $sformatf("FWQ_STATUS[%0d]", sc);
      status_desc.listed = 32'h0000_031F;

      write_reg(data_desc.addr, {4'hF, 12'h0, mr_data, mr_addr}, "with an MRW");
      expect_reg(data_desc, data_desc.listed, {16'h0, mr_data, mr_addr}, "with an MRW");
      env.phy.clear_records();
      env.phy.record_sc = sc;
      env.phy.recording = 1'b1;
      write_reg(push_desc.addr, {27'h7FF_FFFF, 1'(rank), 1'b1, 3'(FW_MRW)}, "with an MRW");
      env.fw.wait_fwq_idle(sc);
      env.wait_cycles(8);
      env.phy.recording = 1'b0;

      found = 0;
      foreach (env.phy.events[index]) begin
        cmd = env.phy.events[index].cmd;
        if (env.phy.events[index].sc != sc || cmd.cmd != CMD_MRW) continue;
        found++;
        if (int'(cmd.rank) != rank || cmd.mr_addr != mr_addr || cmd.mr_data != mr_data) begin
          epm_log::error($sformatf("subchannel %0d MRW r%0d addr 0x%02h data 0x%02h, pushed r%0d addr 0x%02h data 0x%02h",
                                   sc, cmd.rank, cmd.mr_addr, cmd.mr_data, rank, mr_addr,
                                   mr_data));
        end
      end
      if (found != 1) begin
        epm_log::error($sformatf("subchannel %0d: %0d MRW at the PHY for one push of 0x%08h", sc,
                                 found, {27'h7FF_FFFF, 1'(rank), 1'b1, 3'(FW_MRW)}));
      end
      expect_reg(push_desc, push_desc.listed, 32'h0, "after a push");
      expect_reg(status_desc, status_desc.listed, 32'h0000_0100, "after the MRW ran");
    endtask

    // Extent commands written with every unlisted bit of EXT_CMD set
    local task ext_command(input epm_extcmd_e op, input int host, input int extent,
                           input string what);
      epm_extcmd_t   command;
      epm_extres_e   expected;
      int            waited;
      epm_reg_desc_t status_desc;
      command.op     = op;
      command.clear  = 1'b0;
      command.host   = epm_host_t'(host);
      command.extent = epm_extent_id_t'(extent);
      expected       = env.model.command_start(command, $realtime);
      write_reg(REG_EXT_CMD, {3'h7, 1'b0, 1'b1, 3'(op), 4'hF, epm_host_t'(host), 7'h7F,
                              epm_extent_id_t'(extent)}, what);
      command_wait(what, expected, 20000, waited);
      env.fw.check_extent(extent);
      status_desc.addr   = REG_EXT_STATUS;
      status_desc.name   = "EXT_STATUS";
      status_desc.listed = 32'h0000_00F1;
      expect_reg(status_desc, status_desc.listed, {24'h0, 4'(expected), 4'h0}, {"after ", what});
      env.apb.expect_read(REG_EXT_CMD, ALL_BITS, 32'h0, "EXT_CMD reads zero");
    endtask

    local task check_int_status();
      epm_reg_desc_t desc;
      logic [31:0]   raised;
      desc.addr   = REG_INT_STATUS;
      desc.name   = "INT_STATUS";
      desc.listed = 32'h0000_007F;
      read_reg(REG_INT_STATUS, raised, "with causes set");
      if (raised[IRQ_FWQ] != 1'b1 || raised[IRQ_EXTENT] != 1'b1) begin
        epm_log::error($sformatf("INT_STATUS 0x%08h after extent commands and a firmware queue run, expected EXTENT and FWQ set",
                                 raised));
      end
      write_reg(REG_INT_STATUS, ~desc.listed, "with the unlisted bits");
      expect_reg(desc, desc.listed, raised, "after a write of the unlisted bits");
      write_reg(REG_INT_STATUS, ALL_BITS, "with every bit");
      expect_reg(desc, desc.listed, 32'h0, "after a write of every bit");
    endtask

    // ========================================================================
    // Test
    // ========================================================================

    virtual task run();
      logic [31:0]   data;
      epm_reg_desc_t desc;
      epm_host_req   write;
      use_queues();
      build_table();
      env.power_on();

      // The block does not refresh while CTRL.ENABLE is 0, so the device
      // model is told that refresh is off until the block is configured.
      // The sweep of the switched build outlasts the device's postponement
      // limit.
      env.ctl.refresh.enable = 1'b0;

      // Histogram bins are zeroed after the reset
      env.wait_cycles(300);
      foreach (regs[index]) sweep(regs[index]);
      epm_log::info($sformatf("%0d registers swept with the core disabled", regs.size()));

      // Write in the first cycle after a core reset, then every reset value
      reset_then_access(1'b1, REG_SCHED1, 32'hFABC_D123, data);
      foreach (regs[index]) if (regs[index].addr == REG_SCHED1) desc = regs[index];
      expect_reg(desc, desc.listed, 32'h0ABC_0123, "written in the first cycle after a core reset");
      expect_reset_values(REG_SCHED1);

      // Read in the first cycle after a core reset
      reset_then_access(1'b0, REG_TIM0, 32'h0, data);
      if (data != {RST_T_RC, RST_T_RAS, RST_T_RP, RST_T_RCD}) begin
        epm_log::error($sformatf("TIM0 read 0x%08h in the first cycle after a core reset, expected 0x%08h",
                                 data, {RST_T_RC, RST_T_RAS, RST_T_RP, RST_T_RCD}));
      end

      // Registers whose writes act, with the block running
      env.configure();
      env.wait_ports_ready();
      write_reg(REG_CTRL, ALL_BITS, "with every bit");
      env.apb.expect_read(REG_CTRL, ALL_BITS, 32'h1, "CTRL after a write of every bit");
      env.apb.expect_read(REG_STATUS, 32'hFFFF_000F, 32'h1, "STATUS with the core enabled");
      check_commit(mem(0));
      for (int sc = 0; sc < SUBCHANNELS; sc++) check_fwq(sc);
      check_int_status();
      ext_command(EXTCMD_RELEASE, mem(1), own_extent(mem(1)), "Release with unlisted bits");
      ext_command(EXTCMD_ADD, mem(1), own_extent(mem(1)), "Add with unlisted bits");
      ext_command(EXTCMD_NONE, mem(1), own_extent(mem(1)), "undefined op with unlisted bits");
      write = send(mem(1), OPC_WRITE, CLASS_BW, own_line(0, 5));
      wait_answer(write, 80000);
      void'(send(mem(1), OPC_READ, CLASS_BW, own_line(0, 5)));
      env.wait_quiet();

      epm_log::info($sformatf("%0d accesses checked for their wait states, %0d with the wrong count",
                              accesses_checked, wait_errors));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Request credit overrun
  // ==========================================================================

  // Reads and writes of some hosts on their region 0, each handed to the
  // driver only while its host holds a credit of its class, so that no lane
  // waits for a credit and a directed request goes out at once.
  class epm_credited_source extends epm_host_source;
    epm_host_agent agent;
    epm_random     random;
    int            hosts[$];
    int            remaining;

    function new(input epm_host_agent agent, input int count, input logic [31:0] salt);
      this.agent = agent;
      remaining  = count;
      random     = new(salt);
    endfunction

    virtual function int pending();
      return (hosts.size() == 0) ? 0 : remaining;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      epm_class_e  cls;
      if (remaining == 0 || hosts.size() == 0 || random.chance(20)) return null;
      host = hosts[random.range(0, hosts.size() - 1)];
      cls  = random.chance(25) ? CLASS_LAT : CLASS_BW;
      if (agent.credits[host][cls] == 0) return null;
      req = new(random.chance(60) ? OPC_READ : OPC_WRITE, cls,
                haddr_make(UNIT_OWN, 0, random.range(0, 1023)));
      if (req.opcode == OPC_WRITE) req.data = random.line();
      req.host = epm_host_t'(host);
      remaining--;
      return req;
    endfunction
  endclass

  function automatic string class_name(input epm_class_e cls);
    if (cls == CLASS_LAT) return "latency";
    return "bandwidth";
  endfunction

  typedef struct {
    int         host;
    epm_class_e cls;
    bit         pooled;
    int         lane_first;
    int         lane_over;
  } epm_overrun_case_t;

  // Each case spends every credit of one class of one host and sends one
  // message more. Either the earlier messages have been admitted and their
  // credits are still on the way back, or they wait in the pool because
  // admission is held for the host (READ_LIMIT 0 for reads of the latency
  // class, CAP_MODE with an empty bucket for the bandwidth class). The
  // other memory hosts send traffic while the earlier messages wait, and in
  // the admitted cases from the drop on, so that the first message finds an
  // idle block and leaves the pool at once.
  class epm_test_credit_overrun extends epm_test;
    localparam int TRAFFIC          = 160;
    localparam int TAG_STEP         = 32;
    localparam int POOL_HOLD_CYCLES = 120;
    // Host cycles from the first credited message to the one without a
    // credit in the admitted cases. On an idle block the first message has
    // left the pool by then, and its credit reaches the host about 9 host
    // cycles after it was sent (the crossing figures of the specification).
    localparam int ADMIT_DELAY = 5;

    epm_credited_source sources[DIRECT_PORTS];

    function new(input epm_env env);
      super.new(env);
    endfunction

    local function string case_text(input epm_overrun_case_t item);
      string earlier;
      earlier = "earlier messages admitted";
      if (item.pooled) earlier = "earlier messages held in the pool";
      return $sformatf("host %0d %s class, %s, lane %0d then %0d", item.host,
                       class_name(item.cls), earlier, item.lane_first, item.lane_over);
    endfunction

    protected function epm_host_req directed(input int host, input epm_class_e cls, input int tag,
                                             input int lane, input int line);
      epm_host_req   req;
      epm_host_agent agent;
      req      = new(OPC_READ, cls, own_line(0, line));
      req.host = epm_host_t'(host);
      req.tag  = tag;
      req.lane = env.switched ? lane : -1;
      agent    = env.agent_of(host);
      agent.urgent.push_back(req);
      return req;
    endfunction

    // The agent flags a credit held beyond those advertised when it arrives
    protected task wait_credits(input int host, input epm_class_e cls, input string when);
      epm_host_agent agent;
      int            waited;
      agent  = env.agent_of(host);
      waited = 0;
      while (agent.credits[host][cls] < agent.credit_limit[host][cls] && waited < 20000) begin
        env.wait_cycles(1);
        waited++;
      end
      expect_credits(host, cls, when);
    endtask

    protected function void expect_credits(input int host, input epm_class_e cls,
                                           input string when);
      epm_host_agent agent;
      agent = env.agent_of(host);
      if (agent.credits[host][cls] != agent.credit_limit[host][cls]) begin
        epm_log::error($sformatf("host %0d holds %0d %s credits %s, expected the %0d advertised (%0d returned against %0d spent)",
                                 host, agent.credits[host][cls],
                                 class_name(cls), when,
                                 agent.credit_limit[host][cls], agent.credits_got[host][cls],
                                 agent.credits_spent[host][cls]));
      end
    endfunction

    protected task expect_protocol(input bit expected, input string when);
      logic [31:0] status;
      env.apb.read(REG_INT_STATUS, status);
      if (status[IRQ_PROTOCOL] != expected) begin
        epm_log::error($sformatf("INT_STATUS.PROTOCOL is %0d %s, expected %0d",
                                 status[IRQ_PROTOCOL], when, expected));
      end
    endtask

    // Admission held for the host, or its settings restored
    protected task hold(input int host, input epm_class_e cls, input bit on);
      epm_host_setup setup;
      setup = env.setup.host[host];
      if (cls == CLASS_LAT) begin
        setup.qos.read_limit = on ? 9'd0 : (env.switched ? RST_SW_READ_LIMIT : RST_READ_LIMIT);
      end else begin
        setup.qos.cap_mode    = on;
        setup.qos.token_rate  = on ? 16'd0 : RST_TOKEN_RATE;
        setup.qos.token_depth = on ? 16'd0 : RST_TOKEN_DEPTH;
      end
      env.fw.program_host(host, setup);
      env.fw.commit();
    endtask

    local task start_traffic(input int except, input int round);
      for (int port = 0; port < env.ports; port++) begin
        sources[port] = new(env.agents[port], TRAFFIC, 32'(16 * round + port));
        foreach (env.mem_hosts[index]) begin
          if (env.mem_hosts[index] != except && env.agent_of(env.mem_hosts[index]).port == port) begin
            sources[port].hosts.push_back(env.mem_hosts[index]);
          end
        end
        env.agents[port].source = sources[port];
      end
    endtask

    local task run_case(input epm_overrun_case_t item, input int round);
      epm_host_agent agent;
      epm_host_req   reqs[$];
      epm_host_req   over;
      epm_host_req   again;
      int            limit;
      int            tag_base;
      int            answered;
      int            others[MAX_HOSTS];
      int            malformed;
      int            count;
      string         what;
      agent    = env.agent_of(item.host);
      limit    = agent.credit_limit[item.host][item.cls];
      tag_base = TAG_STEP * round;
      what     = case_text(item);
      epm_log::info($sformatf("case %0d: %s, %0d credits", round, what, limit));

      env.apb.write(REG_INT_STATUS, 32'(1) << IRQ_PROTOCOL);
      expect_protocol(1'b0, {"before the overrun of ", what});
      env.fw.read_counter(REG_ERR_MALFORM, malformed);
      if (item.pooled) start_traffic(item.host, round);
      wait_credits(item.host, item.cls, "before the case");
      answered = env.sb.host_answered[item.host];
      foreach (others[host]) others[host] = env.sb.host_answered[host];
      if (item.pooled) hold(item.host, item.cls, 1'b1);

      // Every credit of the class spent on back-to-back reads
      for (int index = 0; index < limit; index++) begin
        reqs.push_back(directed(item.host, item.cls, tag_base + index, item.lane_first,
                                16 * round + index));
      end
      if (!item.pooled && limit >= ADMIT_DELAY &&
          (item.lane_over == item.lane_first || !env.switched)) begin
        over = directed(item.host, item.cls, tag_base + limit, item.lane_over, 16 * round + limit);
        over.no_credit = 1'b1;
      end else begin
        wait_sent(reqs[$]);
        if (!item.pooled) begin
          while ($realtime < reqs[0].sent + (ADMIT_DELAY - 1) * HOST_PERIOD_PS) begin
            @(env.lane_vif[env.switched ? 0 : agent.port].cb);
          end
        end
        if (item.pooled) begin
          env.wait_cycles(POOL_HOLD_CYCLES);
          if (agent.credits[item.host][item.cls] != 0) begin
            epm_log::error($sformatf("%s: %0d credits came back while admission was held", what,
                                     agent.credits[item.host][item.cls]));
          end
        end

        // The tag of a held message is reused, so a drop must leave it in
        // flight with its one response still to come
        over = directed(item.host, item.cls, item.pooled ? tag_base : tag_base + limit,
                        item.lane_over, 16 * round + limit);
        over.no_credit = 1'b1;
      end
      wait_sent(over);
      epm_log::info($sformatf("%s: message without a credit sent %0.1f host cycles after the first credited one, %0d credits held",
                              what, (over.sent - reqs[0].sent) / HOST_PERIOD_PS,
                              agent.credits[item.host][item.cls]));
      if (!item.pooled) start_traffic(item.host, round);
      env.wait_cycles(60);

      if (item.pooled) begin
        expect_protocol(1'b1, {"while the earlier messages wait, ", what});
        count = env.sb.host_answered[item.host] - answered;
        if (count != 0) begin
          epm_log::error($sformatf("%s: %0d responses while admission was held", what, count));
        end
        hold(item.host, item.cls, 1'b0);
      end
      foreach (reqs[index]) wait_answer(reqs[index]);
      wait_credits(item.host, item.cls, "once the credited messages are answered");
      env.wait_cycles(200);
      expect_credits(item.host, item.cls, "200 cycles later");

      // Credits beyond those advertised, once reported, are dropped so that
      // the later cases spend only credits that the port has given
      if (agent.credits[item.host][item.cls] > limit) agent.credits[item.host][item.cls] = limit;

      expect_protocol(1'b1, {"after the overrun of ", what});
      count = env.sb.host_answered[item.host] - answered;
      if (count != limit) begin
        epm_log::error($sformatf("%s: %0d responses to %0d credited messages and one without a credit",
                                 what, count, limit));
      end

      // The dropped message's tag again, with a credit
      again = directed(item.host, item.cls, over.tag, item.lane_over, 16 * round + limit + 1);
      wait_answer(again);
      env.wait_cycles(200);
      count = env.sb.host_answered[item.host] - answered;
      if (count != limit + 1) begin
        epm_log::error($sformatf("%s: %0d responses after the tag %0d was sent again with a credit, expected %0d",
                                 what, count, over.tag, limit + 1));
      end
      if (again.rsp_status != STS_OK) begin
        epm_log::error($sformatf("%s: tag %0d sent again with a credit answered %s", what,
                                 over.tag, again.rsp_status.name()));
      end
      expect_counter(REG_ERR_MALFORM, malformed, "MALFORMED");

      env.wait_quiet();
      foreach (env.mem_hosts[index]) begin
        if (env.mem_hosts[index] == item.host) continue;
        epm_log::info($sformatf("  host %0d: %0d responses during the case", env.mem_hosts[index],
                                env.sb.host_answered[env.mem_hosts[index]] -
                                others[env.mem_hosts[index]]));
      end
    endtask

    // Region 0 of every memory host cleared on demand
    protected task clear_regions();
      epm_host_agent agent;
      epm_host_req   clear;
      epm_host_req   clears[$];
      foreach (env.mem_hosts[index]) begin
        clear      = new(OPC_WRITE, CLASS_BW, own_line(0, 1023), random.line());
        clear.host = epm_host_t'(mem(index));
        agent      = env.agent_of(mem(index));
        agent.urgent.push_back(clear);
        clears.push_back(clear);
      end
      foreach (clears[index]) wait_answer(clears[index], 80000);
    endtask

    virtual task run();
      epm_overrun_case_t cases[4];
      int                only;

      // Four credits of the bandwidth class, so that the admitted case
      // spends them faster than the first one can come back
      if (!env.switched) env.setup.host[mem(1)].qos.credits_bw = 6'd4;
      env.bring_up();
      clear_regions();

      cases[0] = '{mem(0), CLASS_LAT, 1'b0, 0, 0};
      cases[1] = '{mem(1), CLASS_BW, 1'b0, 1, 0};
      cases[2] = '{mem(2), CLASS_LAT, 1'b1, 0, 1};
      cases[3] = '{mem(3), CLASS_BW, 1'b1, 1, 1};
      only = plusarg_int("overrun_case", -1);
      foreach (cases[index]) if (only < 0 || only == index) run_case(cases[index], index);

      // Every host holds its credits, none beyond
      env.wait_cycles(200);
      for (int host = 0; host < env.hosts; host++) begin
        for (int cls = 0; cls < 2; cls++) expect_credits(host, epm_class_e'(cls), "at the end");
      end
      epm_log::info($sformatf("%0d messages sent without a credit", env.sb.uncredited_sent));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Message in the host cycle of its credit
  // ==========================================================================

  typedef struct {
    int         host;
    epm_class_e cls;
  } epm_same_cycle_case_t;

  // Each round brings one host to zero credits of one class with reads held
  // in the pool, then lifts the hold. In the drop round a write goes in the
  // host cycle in which the first of their credits is presented, and a read
  // of the same line and tag follows in the next host cycle. The read
  // returns the line's older data only if the write was dropped without
  // marking its tag. The control round sends the read alone, one host cycle
  // after the presentation.
  class epm_test_credit_same_cycle extends epm_test_credit_overrun;
    localparam int LINE_BASE       = 100;
    localparam int PRESENT_TIMEOUT = 2000;

    epm_host_req held[$];

    function new(input epm_env env);
      super.new(env);
    endfunction

    local function string case_text(input epm_same_cycle_case_t item);
      return $sformatf("host %0d %s class on lane %0d", item.host, class_name(item.cls),
                       env.lane_of(item.host));
    endfunction

    local function epm_host_req write_line(input int host, input int line);
      epm_host_req   req;
      epm_host_agent agent;
      req      = new(OPC_WRITE, CLASS_BW, own_line(0, line), random.line());
      req.host = epm_host_t'(host);
      req.lane = env.switched ? env.lane_of(host) : -1;
      agent    = env.agent_of(host);
      agent.urgent.push_back(req);
      return req;
    endfunction

    // Index of the first logged event of the host that matches, or -1. A
    // negative class, tag, opcode or cycle matches any.
    local function int find_event(input epm_host_agent agent, input bit credit, input int host,
                                  input int cls, input int tag, input int opcode,
                                  input longint cycle);
      foreach (agent.lane_events[index]) begin
        if (agent.lane_events[index].credit == credit && agent.lane_events[index].host == host &&
            (cls < 0 || agent.lane_events[index].cls == cls) &&
            (tag < 0 || agent.lane_events[index].tag == tag) &&
            (opcode < 0 || int'(agent.lane_events[index].opcode) == opcode) &&
            (cycle < 0 || agent.lane_events[index].cycle == cycle)) begin
          return index;
        end
      end
      return -1;
    endfunction

    // A message seen by the lane monitor in the expected host cycle and lane
    local function void expect_request(input epm_host_agent agent, input int host, input int tag,
                                       input logic [OPC_W-1:0] opcode, input int lane,
                                       input longint cycle, input string what);
      longint seen;
      int     seen_lane;
      int     found;
      seen      = -1;
      seen_lane = -1;
      found     = find_event(agent, 1'b0, host, -1, tag, int'(opcode), -1);
      if (found >= 0) begin
        seen      = agent.lane_events[found].cycle;
        seen_lane = agent.lane_events[found].lane;
      end
      if (seen != cycle || seen_lane != lane) begin
        epm_log::error($sformatf("%s seen in host cycle %0d on lane %0d, expected cycle %0d on lane %0d",
                                 what, seen, seen_lane, cycle, lane));
      end else begin
        epm_log::info($sformatf("%s seen in host cycle %0d on lane %0d", what, seen, seen_lane));
      end
    endfunction

    // Every credit of the class spent on reads while admission is held, so
    // that their credits come back only once the hold is lifted
    local task spend_held(input epm_same_cycle_case_t item, input string what);
      epm_host_agent agent;
      int            limit;
      agent = env.agent_of(item.host);
      limit = agent.credit_limit[item.host][item.cls];
      wait_credits(item.host, item.cls, {"before ", what});
      hold(item.host, item.cls, 1'b1);
      held.delete();
      for (int index = 0; index < limit; index++) begin
        held.push_back(directed(item.host, item.cls, index, env.lane_of(item.host), index));
      end
      wait_sent(held[$]);
      env.wait_cycles(POOL_HOLD_CYCLES);
      if (agent.credits[item.host][item.cls] != 0) begin
        epm_log::error($sformatf("%s: %0d credits came back while admission was held", what,
                                 agent.credits[item.host][item.cls]));
      end
    endtask

    local task expect_outcome(input epm_same_cycle_case_t item, input epm_host_req read,
                              input epm_host_req older, input int answered, input string what);
      int limit;
      int count;
      foreach (held[index]) wait_answer(held[index]);
      wait_answer(read);
      env.wait_cycles(200);
      limit = env.agent_of(item.host).credit_limit[item.host][item.cls];
      if (read.rsp_status != STS_OK) begin
        epm_log::error($sformatf("%s: read of tag %0d answered %s", what, read.tag,
                                 read.rsp_status.name()));
      end else if (read.rsp_data != older.data) begin
        epm_log::error($sformatf("%s: read of tag %0d did not return the data of the earlier write",
                                 what, read.tag));
      end
      count = env.sb.host_answered[item.host] - answered;
      if (count != limit + 1) begin
        epm_log::error($sformatf("%s: %0d responses to %0d held reads and the later read",
                                 what, count, limit));
      end
    endtask

    // In the drop round a write goes in the host cycle of the credit and the
    // read in the next one. In the control round that cycle stays empty.
    local task run_round(input epm_same_cycle_case_t item, input epm_host_req older,
                         input bit drop_round);
      epm_host_agent agent;
      epm_host_req   drop;
      epm_host_req   read;
      int            lane;
      int            limit;
      int            credit_lane;
      longint        cycle;
      int            held_credits;
      int            answered;
      int            malformed;
      string         what;
      agent = env.agent_of(item.host);
      lane  = env.lane_of(item.host);
      limit = agent.credit_limit[item.host][item.cls];
      what  = {drop_round ? "drop round, " : "control round, ", case_text(item)};
      epm_log::info($sformatf("%s, %0d credits", what, limit));

      if (drop_round) begin
        env.apb.write(REG_INT_STATUS, 32'(1) << IRQ_PROTOCOL);
        expect_protocol(1'b0, {"before the ", what});
        env.fw.read_counter(REG_ERR_MALFORM, malformed);
      end
      spend_held(item, what);
      answered = env.sb.host_answered[item.host];

      // The read waits in the driver for the next credit
      read = directed(item.host, item.cls, limit, lane, int'(older.addr[9:0]));
      if (drop_round) begin
        drop      = new(OPC_WRITE, item.cls, older.addr, random.line());
        drop.host = epm_host_t'(item.host);
        drop.tag  = limit;
      end
      agent.lane_events.delete();
      agent.log_lanes = 1'b1;
      fork
        hold(item.host, item.cls, 1'b0);
        begin
          agent.wait_presented(item.host, item.cls, PRESENT_TIMEOUT, credit_lane, cycle);
          held_credits = agent.credits[item.host][item.cls];
          if (drop_round && credit_lane >= 0) agent.send_now(lane, drop);
        end
      join

      if (credit_lane < 0) begin
        epm_log::error($sformatf("%s: no credit presented within %0d host cycles of the hold's end",
                                 what, PRESENT_TIMEOUT));
      end else if (held_credits != 0 || (drop_round && !drop.no_credit)) begin
        epm_log::error($sformatf("%s: the host held %0d credits when the next one was presented",
                                 what, held_credits));
      end else begin
        epm_log::info($sformatf("%s: credit presented on lane %0d in host cycle %0d, no credit held before it%s",
                                what, credit_lane, cycle,
                                drop_round ? ", write without a credit sent in it" : ""));
      end
      expect_outcome(item, read, older, answered, what);
      agent.log_lanes = 1'b0;

      // Messages in the host cycles intended, as the lane monitor saw them
      if (credit_lane >= 0) begin
        if (find_event(agent, 1'b1, item.host, int'(item.cls), -1, -1, cycle) < 0) begin
          epm_log::error($sformatf("%s: lane monitor saw no credit in host cycle %0d", what, cycle));
        end
        if (drop_round) begin
          expect_request(agent, item.host, limit, OPC_WRITE, lane, cycle,
                         {what, ": write without a credit"});
        end else if (find_event(agent, 1'b0, item.host, -1, -1, -1, cycle) >= 0) begin
          epm_log::error($sformatf("%s: a message of the host in host cycle %0d, that of the credit",
                                   what, cycle));
        end
        expect_request(agent, item.host, limit, OPC_READ, lane, cycle + 1, {what, ": read"});
      end

      if (drop_round) begin
        expect_protocol(1'b1, {"after the ", what});
        env.apb.write(REG_INT_STATUS, 32'(1) << IRQ_PROTOCOL);
        expect_protocol(1'b0, {"once cleared after the ", what});
        expect_counter(REG_ERR_MALFORM, malformed, "MALFORMED");
      end else begin
        expect_protocol(1'b0, {"after the ", what});
      end
      wait_credits(item.host, item.cls, {"after the ", what});
      env.wait_cycles(200);
      expect_credits(item.host, item.cls, {"200 cycles after the ", what});
    endtask

    virtual task run();
      epm_same_cycle_case_t cases[$];
      epm_host_req          drop_older[$];
      epm_host_req          control_older[$];

      env.bring_up();
      clear_regions();

      // Both classes on every memory host, which in the switched build puts
      // two hosts on each lane. The lines read later get known data first.
      for (int cls = 0; cls < 2; cls++) begin
        foreach (env.mem_hosts[index]) cases.push_back('{mem(index), epm_class_e'(cls)});
      end
      foreach (cases[index]) begin
        drop_older.push_back(write_line(cases[index].host, LINE_BASE + 2 * int'(cases[index].cls)));
        control_older.push_back(write_line(cases[index].host,
                                           LINE_BASE + 2 * int'(cases[index].cls) + 1));
      end
      foreach (cases[index]) begin
        wait_answer(drop_older[index]);
        wait_answer(control_older[index]);
      end

      foreach (cases[index]) begin
        run_round(cases[index], drop_older[index], 1'b1);
        run_round(cases[index], control_older[index], 1'b0);
      end

      // Every host holds its credits, none beyond
      env.wait_cycles(200);
      for (int host = 0; host < env.hosts; host++) begin
        for (int cls = 0; cls < 2; cls++) expect_credits(host, epm_class_e'(cls), "at the end");
      end
      epm_log::info($sformatf("%0d messages sent without a credit", env.sb.uncredited_sent));
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_regs_unlisted     regs_unlisted;
    epm_test_credit_overrun    credit_overrun;
    epm_test_credit_same_cycle credit_same_cycle;
    case (name)
      "regs_unlisted":     begin regs_unlisted = new(env);     return regs_unlisted;     end
      "credit_overrun":    begin credit_overrun = new(env);    return credit_overrun;    end
      "credit_same_cycle": begin credit_same_cycle = new(env); return credit_same_cycle; end
      default:             return null;
    endcase
  endfunction

endpackage
