// ============================================================================
// epm_tests_port_pkg.sv  Top-level tests of host ports and ingress pool
// ============================================================================

package epm_tests_port_pkg;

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
  // Pool filled through one lane or both
  // ==========================================================================

  typedef enum int {
    SPREAD_LANE0,
    SPREAD_LANE1,
    SPREAD_RANDOM
  } epm_spread_e;

  // The memory hosts take the whole pool in credits and write into a region
  // that the background clear has not reached, so their writes wait in the
  // pool together. The other hosts hold one credit each and are answered
  // with ACCESS at decode. The spread places every host on a lane.
  class epm_test_pool_lanes extends epm_test;
    localparam int FILL_REGION = 1500;
    localparam int OWNER_BW = 11;
    localparam int OWNER_LAT = 2;
    localparam int OTHER_BW = 1;
    localparam int MIN_HELD = 40;

    epm_spread_e spread;

    function new(input epm_env env, input epm_spread_e spread);
      super.new(env);
      this.spread = spread;
    endfunction

    local function bit is_owner(input int host);
      foreach (env.mem_hosts[index]) if (env.mem_hosts[index] == host) return 1'b1;
      return 1'b0;
    endfunction

    virtual task run();
      epm_host_req written[$];
      int          lane_credits[SWITCHED_LANES];
      int          peak;
      int          line;
      if (!env.switched) begin
        epm_log::error("the pool lane tests need the switched build");
        env.finish();
        return;
      end

      // Lanes and credits
      foreach (lane_credits[lane]) lane_credits[lane] = 0;
      for (int host = 0; host < env.hosts; host++) begin
        case (spread)
          SPREAD_LANE0: env.lane_map[host] = 0;
          SPREAD_LANE1: env.lane_map[host] = 1;
          default:      env.lane_map[host] = random.range(0, SWITCHED_LANES - 1);
        endcase
        env.setup.host[host].qos.credits_bw  = 6'(is_owner(host) ? OWNER_BW : OTHER_BW);
        env.setup.host[host].qos.credits_lat = 6'(is_owner(host) ? OWNER_LAT : 0);
        lane_credits[env.lane_map[host]] += is_owner(host) ? OWNER_BW + OWNER_LAT : OTHER_BW;
      end
      epm_log::info($sformatf("credits of the hosts on lane 0: %0d, on lane 1: %0d",
                              lane_credits[0], lane_credits[1]));
      use_queues();
      env.bring_up();

      // Fill the pool
      for (int host = 0; host < env.hosts; host++) begin
        if (!is_owner(host)) begin
          void'(send(host, OPC_READ, CLASS_BW, own_line(FILL_REGION, 0)));
          continue;
        end
        for (int index = 0; index < OWNER_BW + OWNER_LAT; index++) begin
          line = random.range(0, 1023);
          written.push_back(send(host, OPC_WRITE, (index < OWNER_LAT) ? CLASS_LAT : CLASS_BW,
                                 own_line(FILL_REGION, line)));
        end
      end
      peak = 0;
      repeat (3000) begin
        env.wait_cycles(1);
        if (env.sb.outstanding > peak) peak = env.sb.outstanding;
      end
      epm_log::info($sformatf("%0d requests waited at once", peak));
      if (peak < MIN_HELD) begin
        epm_log::error($sformatf("only %0d requests waited at once, expected at least %0d",
                                 peak, MIN_HELD));
      end
      env.wait_quiet();

      // Read every line back, then a mix on the same lanes
      foreach (written[index]) begin
        void'(send(int'(written[index].host), OPC_READ, CLASS_BW, written[index].addr));
      end
      env.wait_quiet();
      for (int round = 0; round < 8; round++) begin
        for (int host = 0; host < env.hosts; host++) begin
          if (!is_owner(host)) begin
            void'(send(host, OPC_WRITE, CLASS_BW, own_line(0, round)));
            continue;
          end
          for (int index = 0; index < 6; index++) begin
            line = random.range(0, 1023);
            void'(send(host, random.chance(50) ? OPC_READ : OPC_WRITE,
                       random.chance(20) ? CLASS_LAT : CLASS_BW,
                       own_line(random.chance(50) ? FILL_REGION : FILL_REGION + 1, line)));
          end
        end
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Access error found again at admission
  // ==========================================================================

  // A read waits in the pool behind the host's outstanding-read limit while
  // its extent is released. It passed the decoder, so the access error comes
  // from the recheck at admission, and the first-error capture must hold the
  // host address of that read.
  class epm_test_access_admission extends epm_test;
    function new(input epm_env env);
      super.new(env);
    endfunction

    virtual task run();
      epm_extres_e   result;
      epm_host_req   first;
      epm_host_req   waiting;
      epm_host_agent agent;
      logic [31:0]   info;
      logic [31:0]   row_col;
      logic [31:0]   address_low;
      logic [31:0]   address_high;
      epm_dline_t    dline;
      epm_dram_addr_t dram;
      int            host;
      int            lane;
      host                                  = mem(1);
      lane                                  = env.lane_of(host);
      agent                                 = env.agent_of(host);
      env.setup.host[host].qos.read_limit   = 9'd1;
      agent.host_rsp_slots[host]            = 0;
      use_queues();
      env.bring_up();

      // The first read stays unanswered while the host grants no credit
      first = send(host, OPC_READ, CLASS_BW, own_line(0, 11));
      env.wait_cycles(400);
      waiting = send(host, OPC_READ, CLASS_BW, haddr_make(UNIT_OWN, 1 + random.range(0, 15),
                                                          random.range(0, 1023)));
      env.wait_cycles(400);
      if (req_item(waiting) == null) epm_log::error("the second read was answered too early");

      fork
        env.fw.extent_command(EXTCMD_RELEASE, host, own_extent(host), 1'b0, result);
        begin
          env.wait_cycles(300);
          agent.rsp_to_grant[lane][host] = agent.rsp_to_grant[lane][host] + 4;
        end
      join
      env.wait_quiet();
      if (result != EXTRES_OK) epm_log::error($sformatf("release ended with result %0d", result));

      expect_counter(REG_ERR_ACCESS, 1, "ACCESS");
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_HA_LO, address_low);
      env.apb.read(REG_FIRST_HA_HI, address_high);
      epm_log::info($sformatf("first-error capture 0x%08h 0x%03h_%08h, read sent to 0x%011h",
                              info, address_high[9:0], address_low, waiting.addr));
      if (!info[0] || info[2:1] != 2'd2 || int'(info[19:16]) != host ||
          {address_high[9:0], address_low} != waiting.addr) begin
        epm_log::error($sformatf("first-error capture 0x%08h 0x%03h_%08h, expected access by host %0d at 0x%011h",
                                 info, address_high[9:0], address_low, host, waiting.addr));
      end

      // Found at admission, so the capture also holds the line
      dline = own_dline(host, waiting.addr);
      dram  = dline_dram(dline);
      env.apb.read(REG_FIRST_RC, row_col);
      if (info[3] || info[5:4] != dline_sc(dline) || info[6] != dram.rank || info[10:8] != dram.bg ||
          info[13:12] != dram.bank || info[31:24] != 8'h0 || row_col[16:0] != dram.row ||
          row_col[21:17] != 5'h0 || row_col[29:24] != dram.col) begin
        epm_log::error($sformatf("first-error capture 0x%08h 0x%08h, expected no scrub, syndrome or entry and the line %s",
                                 info, row_col, dline_text(dline)));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_pool_lanes       pool;
    epm_test_access_admission access_admission;
    case (name)
      "pool_lane0":       begin pool = new(env, SPREAD_LANE0);       return pool;             end
      "pool_lane1":       begin pool = new(env, SPREAD_LANE1);       return pool;             end
      "pool_spread":      begin pool = new(env, SPREAD_RANDOM);      return pool;             end
      "access_admission": begin access_admission = new(env);        return access_admission; end
      default:            return null;
    endcase
  endfunction

endpackage
