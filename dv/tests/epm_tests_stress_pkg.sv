// ============================================================================
// epm_tests_stress_pkg.sv  Randomized stress of extents, resets and traffic
// ============================================================================

package epm_tests_stress_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_scoreboard_pkg::*;
  import epm_fw_cfg_pkg::*;
  import epm_host_agent_pkg::*;
  import epm_env_pkg::*;
  import epm_test_base_pkg::*;
  import epm_ddr5_ref_cfg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int INT_CE = 0;
  localparam int INT_UE = 1;
  localparam int ERR_CLEAR_REARM = 4;

  // Lines planted with errors in one ECC event, one of each fault below
  localparam int ECC_LINES = 8;

  // Core cycles after the last faulty burst before the counters are read.
  // A detection is made a fixed delay after its burst, but a line may wait
  // behind write-buffer copies and zero-fill lines of its subchannel.
  localparam int ECC_SETTLE_CYCLES = 600;

  // Switched build: four memory hosts share the pool of 64 messages with
  // twelve hosts that own nothing and send a little stray traffic.
  localparam int SW_MEM_CREDITS_LAT   = 3;
  localparam int SW_MEM_CREDITS_BW    = 10;
  localparam int SW_STRAY_CREDITS_BW  = 1;
  localparam int SW_MEM_READ_LIMIT    = 40;
  localparam int SW_STRAY_READ_LIMIT  = 8;

  // ==========================================================================
  // Traffic aimed at the memory each host holds now
  // ==========================================================================

  // A host sends its requests to the address units whose extents it holds
  // (its homes), and a share of them to its own unit while that is away, so
  // that released extents still see accesses. Lines planted with ECC errors
  // are never written by the random stream, and are not touched at all
  // while they are being set up or repaired.
  class epm_stress_source extends epm_traffic_source;
    int          homes      [MAX_HOSTS][$];
    int          stray_hosts[$];
    int          stray_percent;

    epm_haddr_t  ecc_lines  [MAX_HOSTS][$];
    bit          ecc_live   [MAX_HOSTS];
    int          ecc_percent;
    epm_host_req ecc_reads  [$];

    int          lane_sent  [LANES_MAX];
    int          host_sent  [MAX_HOSTS];

    function new(input int port);
      super.new(port, -1);
      stray_percent = 10;
      ecc_percent   = 0;
      foreach (ecc_live[host]) ecc_live[host] = 1'b0;
      foreach (lane_sent[lane]) lane_sent[lane] = 0;
      foreach (host_sent[host]) host_sent[host] = 0;
    endfunction

    function void add_home(input int host, input int unit);
      homes[host].push_back(unit);
    endfunction

    function void drop_home(input int host, input int unit);
      foreach (homes[host][index]) if (homes[host][index] == unit) begin
        homes[host].delete(index);
        return;
      end
    endfunction

    function bit is_ecc_line(input int host, input epm_haddr_t addr);
      foreach (ecc_lines[host][index]) if (ecc_lines[host][index] == addr) return 1'b1;
      return 1'b0;
    endfunction

    local function int pick_host();
      int host;
      if (stray_hosts.size() != 0 && random.chance(stray_percent)) begin
        return stray_hosts[random.range(0, stray_hosts.size() - 1)];
      end
      for (int attempt = 0; attempt < 4; attempt++) begin
        host = hosts[random.range(0, hosts.size() - 1)];
        if (homes[host].size() != 0 || random.chance(stray_percent)) return host;
      end
      return -1;
    endfunction

    local function epm_haddr_t home_line(input int host);
      int unit;
      unit = homes[host][random.range(0, homes[host].size() - 1)];
      if (unit == UNIT_OWN && hot[host].size() != 0 && random.chance(hot_percent)) begin
        return hot[host][random.range(0, hot[host].size() - 1)];
      end
      return haddr_make(unit, first_region + random.range(0, regions - 1), random.range(0, 1023));
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      bit          ecc_pick;
      if (remaining == 0 || hosts.size() == 0 || random.chance(idle_percent)) return null;
      host = pick_host();
      if (host < 0) return null;
      req        = new();
      req.host   = epm_host_t'(host);
      req.opcode = random.chance(read_percent) ? OPC_READ : OPC_WRITE;
      req.cls    = random.chance(lat_percent) ? CLASS_LAT : CLASS_BW;

      // A stray host has no latency-class credit, and a request waiting for
      // one would hold its lane for good
      foreach (stray_hosts[index]) if (stray_hosts[index] == host) req.cls = CLASS_BW;
      if (random.chance(malformed_percent)) begin
        req.opcode = random.chance(50) ? 3'd0 : 3'(random.range(3, 7));
      end

      ecc_pick = 1'b0;
      if (errors[host].size() != 0 && random.chance(error_percent)) begin
        req.addr = errors[host][random.range(0, errors[host].size() - 1)];
      end else if (ecc_live[host] && ecc_lines[host].size() != 0 && random.chance(ecc_percent)) begin
        req.addr = ecc_lines[host][random.range(0, ecc_lines[host].size() - 1)];
        ecc_pick = 1'b1;
      end else if (homes[host].size() != 0 && !random.chance(stray_percent)) begin
        req.addr = home_line(host);
      end else begin
        req.addr = haddr_make(UNIT_OWN, first_region + random.range(0, regions - 1),
                              random.range(0, 1023));
      end

      // Planted lines: read only while live, left alone otherwise
      if (is_ecc_line(host, req.addr)) begin
        if (!ecc_live[host]) begin
          while (is_ecc_line(host, req.addr)) req.addr = req.addr ^ epm_haddr_t'(1);
        end else if (req.opcode == OPC_WRITE) begin
          req.opcode = OPC_READ;
        end
        if (ecc_live[host] && req.opcode == OPC_READ) ecc_reads.push_back(req);
      end else if (ecc_pick && req.opcode == OPC_WRITE) begin
        req.opcode = OPC_READ;
      end

      if (req.opcode == OPC_WRITE) req.data = random.line();
      if (remaining > 0) remaining--;
      lane_sent[lane]++;
      host_sent[host]++;
      return req;
    endfunction
  endclass

  // ==========================================================================
  // One planted line
  // ==========================================================================

  class epm_ecc_line;
    int            host;
    epm_haddr_t    addr;
    epm_dline_t    dline;
    epm_ecc_kind_e kind;
    logic [7:0]    syndrome;
    string         fault;
  endclass

  // ==========================================================================
  // Stress: extent commands, port resets, scrub, temperature and ECC errors
  // ==========================================================================

  // Every memory host sends reads and writes of both classes to the extents
  // it holds, with some requests aimed at foreign, free and released ranges
  // and a few malformed ones. A region is written once before the host reads
  // it, so that its demand clear finishes and the reads reach the DRAM. While
  // the traffic runs, one event at a time is drawn: a Reassign of the next
  // owner's extent to the host and back, a Release and Add of the host's own
  // extent, the same with its free extent added in between, a host-port
  // reset alone or during a Release, a change of the patrol scrub, or a set
  // of lines planted with correctable and uncorrectable errors. The
  // temperature flag of each channel is redrawn between events. The
  // scoreboard checks every response against the reference model, the
  // error counters are checked against the bursts that the DDR5 models
  // returned, and the cycle watchdog of the testbench is the hang check.
  class epm_test_stress extends epm_test;
    localparam int EVENTS = 7;

    epm_stress_source traffic[DIRECT_PORTS];
    int               event_count[EVENTS];

    // ---- Error books ----
    longint unsigned  dram_ce_base;
    longint unsigned  dram_ue_base;
    int               scrub_ce_seen;
    int               scrub_ue_seen;
    int               planted_ce;
    int               planted_ue;
    int               detected_ce;
    int               detected_ue;
    int               detected_scrub_ce;
    int               detected_scrub_ue;
    int               poisoned_responses;
    int               ecc_events_with_scrub;
    int               warming;
    bit               resetting;

    function new(input epm_env env);
      super.new(env);
      foreach (event_count[index]) event_count[index] = 0;
      planted_ce            = 0;
      planted_ue            = 0;
      detected_ce           = 0;
      detected_ue           = 0;
      detected_scrub_ce     = 0;
      detected_scrub_ue     = 0;
      poisoned_responses    = 0;
      ecc_events_with_scrub = 0;
    endfunction

    function epm_stress_source source_of(input int host);
      return traffic[env.agent_of(host).port];
    endfunction

    // ---- Setup ----
    // The switched pool of 64 messages goes mostly to the memory hosts, and
    // the outstanding reads of all hosts sum to the specified 256.
    function void use_setup();
      bit memory;
      env.setup.refresh.same_bank = random.chance(70);
      if (!env.switched) return;
      for (int host = 0; host < env.hosts; host++) begin
        memory = 1'b0;
        foreach (env.mem_hosts[index]) memory |= env.mem_hosts[index] == host;
        env.setup.host[host].qos.credits_lat = memory ? 6'(SW_MEM_CREDITS_LAT) : 6'd0;
        env.setup.host[host].qos.credits_bw  = memory ? 6'(SW_MEM_CREDITS_BW) :
                                                        6'(SW_STRAY_CREDITS_BW);
        env.setup.host[host].qos.read_limit  = memory ? 9'(SW_MEM_READ_LIMIT) :
                                                        9'(SW_STRAY_READ_LIMIT);
      end
    endfunction

    // ---- Traffic ----
    function void use_traffic();
      epm_host_agent agent;
      int            port;
      int            host;
      bit            memory;
      for (port = 0; port < env.ports; port++) begin
        traffic[port]                   = new(port);
        traffic[port].regions           = random.range(1, 2);
        traffic[port].read_percent      = random.range(50, 80);
        traffic[port].lat_percent       = random.range(10, 40);
        traffic[port].idle_percent      = random.range(0, 10);
        traffic[port].error_percent     = random.range(3, 8);
        traffic[port].malformed_percent = 1;
        traffic[port].ecc_percent       = random.range(5, 15);
      end
      foreach (env.mem_hosts[index]) begin
        host  = mem(index);
        agent = env.agent_of(host);
        port  = agent.port;
        traffic[port].hosts.push_back(host);
        traffic[port].make_hot(host, random.range(4, 32));

        // Lines that become legal while an extent is moved here or added
        for (int line = 0; line < 16; line++) begin
          traffic[port].errors[host].push_back(haddr_make(UNIT_FOREIGN, random.range(0, 3),
                                                          random.range(0, 1023)));
          traffic[port].errors[host].push_back(haddr_make(UNIT_FREE, random.range(0, 1),
                                                          random.range(0, 1023)));
        end
        traffic[port].errors[host].push_back(haddr_make(UNIT_NONE, random.range(0, 255),
                                                        random.range(0, 1023)));
      end
      if (env.switched) begin
        for (host = 0; host < env.hosts; host++) begin
          memory = 1'b0;
          foreach (env.mem_hosts[index]) memory |= env.mem_hosts[index] == host;
          if (!memory) traffic[0].stray_hosts.push_back(host);
        end
      end
      for (port = 0; port < env.ports; port++) begin
        env.agents[port].source              = traffic[port];
        env.agents[port].knobs.rsp_slots     = random.range(8, 24);
        env.agents[port].knobs.hold_max      = random.range(0, 6);
        env.agents[port].knobs.stall_percent = random.range(0, 2);
        env.agents[port].knobs.stall_max     = random.range(10, 200);
      end
    endfunction

    // ---- Directed writes ----
    function epm_host_req queue_write(input int host, input epm_haddr_t addr);
      epm_host_req   req;
      epm_host_agent agent;
      req      = new(OPC_WRITE, CLASS_BW, addr, random.line());
      req.host = epm_host_t'(host);
      req.lane = env.lane_of(host);
      agent    = env.agent_of(host);
      agent.urgent.push_back(req);
      return req;
    endfunction

    // A write to each traffic region of a unit, so that the regions are
    // cleared on demand before the host reads them. A parked write is
    // admitted within 4,096 x 4 cycles with three other demands.
    task warm(input int host, input int unit);
      epm_stress_source source;
      epm_host_req      writes[$];
      epm_haddr_t       addr;
      source = source_of(host);
      for (int region = source.first_region; region < source.first_region + source.regions;
           region++) begin
        addr = haddr_make(unit, region, random.range(0, 1023));
        while (source.is_ecc_line(host, addr)) addr = addr ^ epm_haddr_t'(1);
        writes.push_back(queue_write(host, addr));
      end
      foreach (writes[index]) wait_answer(writes[index], 40000);
      source.add_home(host, unit);
    endtask

    // ---- Events ----
    // An Add that finds every clear slot busy ends BUSY, so firmware tries
    // again once a slot may have come free
    task add_extent(input int host, input int extent);
      epm_extres_e expected;
      int          waited;
      int          tries;
      tries = 0;
      do begin
        if (tries != 0) env.wait_cycles(100);
        command_start(EXTCMD_ADD, host, extent, 1'(random.range(0, 1)), expected);
        command_wait($sformatf("Add of extent %0d for host %0d", extent, host), expected, 20000,
                     waited);
        tries++;
      end while (expected == EXTRES_BUSY && tries < 50);
      if (expected == EXTRES_BUSY) begin
        epm_log::error($sformatf("Add of extent %0d for host %0d still BUSY after %0d tries", extent,
                                 host, tries));
      end
      env.fw.check_extent(extent);
    endtask

    task port_reset(input int host);
      epm_host_req   first;
      epm_host_agent agent;
      int            port;
      port       = env.agent_of(host).port;
      agent      = env.agents[port];
      first      = new(OPC_WRITE, epm_class_e'(random.range(0, 1)),
                       haddr_make(UNIT_OWN, random.range(0, 1), random.range(0, 1023)), random.line());
      first.host = epm_host_t'(host);
      first.lane = env.lane_of(host);

      // The first request is queued once the agent has seen the port go
      // down, since one queued earlier can leave before the reset edge.
      resetting = 1'b1;
      fork
        begin
          env.host_reset(port, random.range(1, 20));
          resetting = 1'b0;
        end
      join_none
      while (agent.ready) env.wait_cycles(1);
      agent.urgent.push_back(first);
      while (resetting) env.wait_cycles(1);
      env.wait_ports_ready();
      env.wait_cycles(200);
      if (!agent.first_access_prompt()) begin
        epm_log::error($sformatf("port %0d: first request after its reset not sent with the first credit",
                                 port));
      end
    endtask

    task scrub_on(input int interval);
      env.apb.write(REG_SCRUB_RATE, 32'(random.range(0, 128)));
      env.apb.write(REG_SCRUB_CTRL, {24'(interval), 7'h0, 1'b1});
      epm_log::info($sformatf("patrol scrub on, INTERVAL %0d", interval));
    endtask

    task scrub_change();
      if (random.chance(25)) begin
        env.apb.write(REG_SCRUB_CTRL, 32'h0);
        epm_log::info("patrol scrub off");
      end else begin
        scrub_on(random.range(8, 128));
      end
    endtask

    // ========================================================================
    // ECC errors
    // ========================================================================

    function longint unsigned dram_ce();
      longint unsigned total = 0;
      foreach (ecc_ce_reads[name]) total += ecc_ce_reads[name];
      return total;
    endfunction

    function longint unsigned dram_ue();
      longint unsigned total = 0;
      foreach (ecc_ue_reads[name]) total += ecc_ue_reads[name];
      return total;
    endfunction

    task read_errors(output int ce, output int ue, output int scrub_ce, output int scrub_ue);
      logic [31:0] data;
      env.fw.read_counter(REG_ERR_CE, ce);
      env.fw.read_counter(REG_ERR_UE, ue);
      env.apb.read(REG_ERR_SCRUB, data);
      scrub_ce = int'(data[15:0]);
      scrub_ue = int'(data[31:16]);
    endtask

    // Outside an ECC event no line holds an error, so ERR_CE and ERR_UE
    // equal the faulty bursts the DDR5 models returned since bring-up, the
    // scrub counters stand where the last event left them, and neither
    // interrupt cause is set.
    task check_error_books(input string when);
      int          ce;
      int          ue;
      int          scrub_ce;
      int          scrub_ue;
      logic [31:0] status;
      read_errors(ce, ue, scrub_ce, scrub_ue);
      if (longint'(ce) != longint'(dram_ce() - dram_ce_base) ||
          longint'(ue) != longint'(dram_ue() - dram_ue_base) || scrub_ce != scrub_ce_seen ||
          scrub_ue != scrub_ue_seen) begin
        epm_log::error($sformatf(
                       "%s: ERR_CE %0d ERR_UE %0d ERR_SCRUB %0d/%0d, expected %0d %0d from the DRAM bursts and %0d/%0d",
                       when, ce, ue, scrub_ce, scrub_ue, dram_ce() - dram_ce_base,
                       dram_ue() - dram_ue_base, scrub_ce_seen, scrub_ue_seen));
      end
      env.apb.read(REG_INT_STATUS, status);
      if (status[INT_CE] || status[INT_UE]) begin
        epm_log::error($sformatf("%s: INT_STATUS 0x%02h has an ECC cause set", when, status));
      end
      if (env.apb_vif.irq !== 1'b0) begin
        epm_log::error($sformatf("%s: o_irq %b with INT_MASK on CE and UE only", when,
                                 env.apb_vif.irq));
      end
    endtask

    function bit lines_busy(input int host, input epm_ecc_line lines[$]);
      epm_stress_source source;
      epm_host_agent    agent;
      source = source_of(host);
      agent  = env.agent_of(host);
      for (int tag = 0; tag < TAGS; tag++) begin
        if (env.sb.inflight[host][tag] == null) continue;
        foreach (lines[index]) begin
          if (env.sb.inflight[host][tag].req.addr == lines[index].addr) return 1'b1;
        end
      end
      for (int lane = 0; lane < agent.lanes; lane++) begin
        if (agent.waiting[lane] != null && int'(agent.waiting[lane].host) == host &&
            source.is_ecc_line(host, agent.waiting[lane].addr)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    task wait_lines_idle(input int host, input epm_ecc_line lines[$]);
      int waited;
      waited = 0;
      while (lines_busy(host, lines)) begin
        env.wait_cycles(8);
        waited += 8;
        if (waited > 40000) $fatal(1, "requests to the planted lines of host %0d never finished", host);
      end
    endtask

    // Host writes of fresh data to every planted line, waited for until the
    // data bits are in the DRAM
    task write_lines(input int host, input epm_ecc_line lines[$]);
      epm_host_req writes[$];
      foreach (lines[index]) writes.push_back(queue_write(host, lines[index].addr));
      foreach (writes[index]) wait_answer(writes[index], 40000);
      foreach (writes[index]) begin
        if (writes[index].rsp_status != STS_OK) begin
          epm_log::error($sformatf("planted line write %s answered %s", writes[index].text(),
                                   writes[index].rsp_status.name()));
        end
        wait_landed(lines[index].dline, writes[index].data);
      end
    endtask

    // Fault of line k: CE data bit, CE check bit, CE in two beats, UE two
    // data bits, UE data and check bit, UE two check bits, a CE beat below a
    // UE beat, and a UE beat below a CE beat
    function void plant(input epm_ecc_line line, input int fault);
      int        low;
      int        high;
      int        first;
      int        second;
      epm_beat_t masks[BURST_BEATS];
      low  = random.range(0, BURST_BEATS - 2);
      high = random.range(low + 1, BURST_BEATS - 1);
      first  = random.range(0, DATA_BEAT_W - 1);
      second = (first + random.range(1, DATA_BEAT_W - 1)) % DATA_BEAT_W;
      foreach (masks[beat]) masks[beat] = '0;
      case (fault)
        0: begin
          masks[low]  = epm_beat_t'(1) << first;
          line.fault  = "CE data bit";
        end
        1: begin
          masks[low]  = epm_beat_t'(1) << (DATA_BEAT_W + random.range(0, 7));
          line.fault  = "CE check bit";
        end
        2: begin
          masks[low]  = epm_beat_t'(1) << first;
          masks[high] = epm_beat_t'(1) << second;
          line.fault  = "CE in two beats";
        end
        3: begin
          masks[low]  = (epm_beat_t'(1) << first) | (epm_beat_t'(1) << second);
          line.fault  = "UE two data bits";
        end
        4: begin
          masks[low]  = (epm_beat_t'(1) << first) |
                        (epm_beat_t'(1) << (DATA_BEAT_W + random.range(0, 7)));
          line.fault  = "UE data and check bit";
        end
        5: begin
          first       = random.range(0, 6);
          masks[low]  = (epm_beat_t'(1) << (DATA_BEAT_W + first)) |
                        (epm_beat_t'(1) << (DATA_BEAT_W + random.range(first + 1, 7)));
          line.fault  = "UE two check bits";
        end
        6: begin
          masks[low]  = epm_beat_t'(1) << first;
          masks[high] = (epm_beat_t'(1) << first) | (epm_beat_t'(1) << second);
          line.fault  = "CE beat below a UE beat";
        end
        default: begin
          masks[low]  = (epm_beat_t'(1) << first) | (epm_beat_t'(1) << second);
          masks[high] = epm_beat_t'(1) << second;
          line.fault  = "UE beat below a CE beat";
        end
      endcase

      // Expected outcome from the specification's code, on the stored burst
      line.kind = ecc_burst_kind(env.backdoor.peek(int'(dline_sc(line.dline)),
                                                   dline_dram(line.dline)), line.syndrome);
      if (line.kind != ECC_CLEAN) begin
        epm_log::error($sformatf("%s: stored burst decodes %s before the flip",
                                 dline_text(line.dline), line.kind.name()));
      end
      foreach (masks[beat]) begin
        if (masks[beat] != '0) begin
          env.backdoor.flip(int'(dline_sc(line.dline)), dline_dram(line.dline), beat, masks[beat]);
        end
      end
      line.kind = ecc_burst_kind(env.backdoor.peek(int'(dline_sc(line.dline)),
                                                   dline_dram(line.dline)), line.syndrome);
      if (line.kind == ECC_UE) env.sb.poisoned[line.dline] = 1'b1;
      else env.sb.corrupted[line.dline] = 1'b1;
    endfunction

    // Capture after the event: the first detection must be one of the
    // planted lines, with its kind and the syndrome of its lowest faulty beat
    task check_capture(input epm_ecc_line lines[$], input int detections, input int host_detections,
                       input int scrub_detections);
      logic           [31:0] info;
      logic           [31:0] row_col;
      logic           [31:0] low;
      logic           [31:0] high;
      epm_dram_addr_t        dram;
      bit                    found;
      env.apb.read(REG_FIRST_INFO, info);
      env.apb.read(REG_FIRST_RC, row_col);
      env.apb.read(REG_FIRST_HA_LO, low);
      env.apb.read(REG_FIRST_HA_HI, high);
      if (detections == 0) begin
        if (info[0]) epm_log::error($sformatf("capture 0x%08h taken with no detection", info));
        return;
      end
      found = 1'b0;
      foreach (lines[index]) begin
        dram = dline_dram(lines[index].dline);
        if (info[5:4] == dline_sc(lines[index].dline) && info[6] == dram.rank &&
            info[10:8] == dram.bg && info[13:12] == dram.bank && row_col[16:0] == dram.row &&
            row_col[29:24] == dram.col) begin
          found = 1'b1;
          if (int'(info[2:1]) != (lines[index].kind == ECC_UE ? 1 : 0) ||
              info[31:24] != lines[index].syndrome) begin
            epm_log::error($sformatf("capture 0x%08h of %s (%s): expected %s with syndrome %02h",
                                     info, dline_text(lines[index].dline), lines[index].fault,
                                     lines[index].kind.name(), lines[index].syndrome));
          end
        end
      end
      if (!info[0] || info[2:1] > 2'd1 || !found || info[19:16] != 4'h0 || low != 0 || high != 0) begin
        epm_log::error($sformatf("capture 0x%08h 0x%08h 0x%08h_%08h is not a detection of a planted line",
                                 info, row_col, high, low));
      end
      if ((info[3] && scrub_detections == 0) || (!info[3] && host_detections == 0)) begin
        epm_log::error($sformatf("capture SCRUB %0d with %0d host and %0d scrub detections",
                                 info[3], host_detections, scrub_detections));
      end
    endtask

    // Lines of one host's first traffic region get one fault each. The
    // random stream reads them while they are live, and the scrubber may
    // reach them too. They are written again before the books are checked.
    task ecc_event(input int host, input bit scrub_near);
      epm_stress_source source;
      epm_ecc_line      lines[$];
      epm_ecc_line      line;
      int               saved_error[DIRECT_PORTS];
      int               saved_stray[DIRECT_PORTS];
      int               offsets[$];
      int               offset;
      int               ce[2];
      int               ue[2];
      int               scrub_ce[2];
      int               scrub_ue[2];
      longint unsigned  bursts_ce;
      longint unsigned  bursts_ue;
      int               poison_before;
      int               reads_ce;
      int               reads_ue;
      int               lines_ce;
      int               ok;
      int               host_detections;
      int               scrub_detections;
      source = source_of(host);

      // No access errors from here on, so the capture can only take ECC
      for (int port = 0; port < env.ports; port++) begin
        saved_error[port]           = traffic[port].error_percent;
        saved_stray[port]           = traffic[port].stray_percent;
        traffic[port].error_percent = 0;
        traffic[port].stray_percent = 0;
      end
      if (scrub_near) scrub_on(8);

      // Lines, left alone by the random stream until they are planted
      while (offsets.size() < ECC_LINES) begin
        offset = random.range(0, 1023);
        foreach (offsets[index]) if (offsets[index] == offset) offset = -1;
        if (offset >= 0) offsets.push_back(offset);
      end
      foreach (offsets[index]) begin
        line       = new();
        line.host  = host;
        line.addr  = haddr_make(UNIT_OWN, source.first_region, offsets[index]);
        line.dline = own_dline(host, line.addr);
        lines.push_back(line);
        source.ecc_lines[host].push_back(line.addr);
      end
      wait_lines_idle(host, lines);
      env.wait_cycles(400);
      check_error_books($sformatf("before the ECC event on host %0d", host));
      env.apb.write(REG_ERR_CLEAR, 32'(1) << ERR_CLEAR_REARM);
      write_lines(host, lines);

      // Written lines leave the write buffer before they are planted
      env.wait_cycles(300);
      read_errors(ce[0], ue[0], scrub_ce[0], scrub_ue[0]);
      bursts_ce     = dram_ce();
      bursts_ue     = dram_ue();
      poison_before = env.sb.poison_seen;
      foreach (lines[index]) plant(lines[index], index);
      source.ecc_reads.delete();
      source.ecc_live[host] = 1'b1;
      env.wait_cycles(random.range(1500, 3000));

      // Stop, let the reads finish, then repair
      source.ecc_live[host] = 1'b0;
      wait_lines_idle(host, lines);
      foreach (source.ecc_reads[index]) wait_answer(source.ecc_reads[index], 40000);
      write_lines(host, lines);
      env.wait_cycles(ECC_SETTLE_CYCLES);
      read_errors(ce[1], ue[1], scrub_ce[1], scrub_ue[1]);
      bursts_ce = dram_ce() - bursts_ce;
      bursts_ue = dram_ue() - bursts_ue;

      // Host reads of the planted lines by outcome
      reads_ce = 0;
      reads_ue = 0;
      foreach (source.ecc_reads[index]) begin
        if (source.ecc_reads[index].rsp_status != STS_OK) continue;
        foreach (lines[line_index]) begin
          if (lines[line_index].addr == source.ecc_reads[index].addr) begin
            if (lines[line_index].kind == ECC_UE) reads_ue++;
            else reads_ce++;
          end
        end
      end
      lines_ce = 0;
      foreach (lines[index]) if (lines[index].kind == ECC_CE) lines_ce++;

      // Counters against the DRAM and the responses
      ok = 1;
      if (longint'(ce[1] - ce[0]) != longint'(bursts_ce) ||
          longint'(ue[1] - ue[0]) != longint'(bursts_ue)) begin
        ok = 0;
      end
      if (env.sb.poison_seen - poison_before != reads_ue) ok = 0;
      if ((ue[1] - ue[0]) - (scrub_ue[1] - scrub_ue[0]) != reads_ue) ok = 0;
      if (scrub_ce[1] - scrub_ce[0] > lines_ce || scrub_ce[1] < scrub_ce[0]) ok = 0;
      if (scrub_ce[1] == scrub_ce[0] && ce[1] - ce[0] != reads_ce) ok = 0;
      if ((ce[1] - ce[0]) - (scrub_ce[1] - scrub_ce[0]) > reads_ce) ok = 0;
      host_detections  = (ce[1] - ce[0]) - (scrub_ce[1] - scrub_ce[0]) + (ue[1] - ue[0]) -
                         (scrub_ue[1] - scrub_ue[0]);
      scrub_detections = (scrub_ce[1] - scrub_ce[0]) + (scrub_ue[1] - scrub_ue[0]);
      epm_log::info($sformatf(
                    "ECC event on host %0d: %0d CE and %0d UE lines planted, the DRAM returned %0d CE and %0d UE bursts, %0d OK reads of CE lines and %0d of UE lines (%0d poisoned), ERR_CE +%0d ERR_UE +%0d ERR_SCRUB.CE +%0d ERR_SCRUB.UE +%0d",
                    host, lines_ce, lines.size() - lines_ce, bursts_ce, bursts_ue, reads_ce,
                    reads_ue, env.sb.poison_seen - poison_before, ce[1] - ce[0], ue[1] - ue[0],
                    scrub_ce[1] - scrub_ce[0], scrub_ue[1] - scrub_ue[0]));
      if (!ok) begin
        epm_log::error($sformatf("ECC event on host %0d: error counters do not match the DRAM bursts and the responses",
                                 host));
      end
      check_capture(lines, int'(bursts_ce + bursts_ue), host_detections, scrub_detections);
      check_causes(bursts_ce != 0, bursts_ue != 0);

      // Books
      planted_ce         += lines_ce;
      planted_ue         += lines.size() - lines_ce;
      detected_ce        += ce[1] - ce[0];
      detected_ue        += ue[1] - ue[0];
      detected_scrub_ce  += scrub_ce[1] - scrub_ce[0];
      detected_scrub_ue  += scrub_ue[1] - scrub_ue[0];
      poisoned_responses += env.sb.poison_seen - poison_before;
      if (scrub_detections != 0) ecc_events_with_scrub++;
      scrub_ce_seen = scrub_ce[1];
      scrub_ue_seen = scrub_ue[1];
      foreach (lines[index]) begin
        env.sb.poisoned.delete(lines[index].dline);
        env.sb.corrupted.delete(lines[index].dline);
      end
      source.ecc_lines[host].delete();
      source.ecc_reads.delete();
      for (int port = 0; port < env.ports; port++) begin
        traffic[port].error_percent = saved_error[port];
        traffic[port].stray_percent = saved_stray[port];
      end
      if (scrub_near) scrub_change();
    endtask

    // Interrupt causes and o_irq after an event, then their clear
    task check_causes(input bit ce, input bit ue);
      logic [31:0] status;
      env.apb.read(REG_INT_STATUS, status);
      if (status[INT_CE] != ce || status[INT_UE] != ue) begin
        epm_log::error($sformatf("INT_STATUS CE %0d UE %0d, expected %0d %0d", status[INT_CE],
                                 status[INT_UE], ce, ue));
      end
      if (env.apb_vif.irq !== (ce || ue)) begin
        epm_log::error($sformatf("o_irq %b with ECC causes %0d %0d", env.apb_vif.irq, ce, ue));
      end
      env.apb.write(REG_INT_STATUS, (32'(1) << INT_CE) | (32'(1) << INT_UE));
      env.wait_cycles(2);
      env.apb.read(REG_INT_STATUS, status);
      if (status[INT_CE] || status[INT_UE] || env.apb_vif.irq !== 1'b0) begin
        epm_log::error($sformatf("INT_STATUS 0x%02h, o_irq %b after the ECC causes were cleared",
                                 status, env.apb_vif.irq));
      end
    endtask

    // ========================================================================
    // Event selection
    // ========================================================================

    task one_event(input int round, input int choice);
      epm_stress_source source;
      epm_stress_source other_source;
      int               host;
      int               other;
      host         = mem(random.range(0, env.mem_hosts.size() - 1));
      other        = env.next_mem_host(host);
      source       = source_of(host);
      other_source = source_of(other);
      event_count[choice]++;
      epm_log::info($sformatf("round %0d: event %0d for host %0d with %0d requests in flight", round,
                              choice, host, env.sb.outstanding));
      if (choice != 6) check_error_books($sformatf("round %0d", round));
      case (choice)
        0: begin
          other_source.drop_home(other, UNIT_OWN);
          command(EXTCMD_REASSIGN, host, own_extent(other), 1'b0);
          warm(host, UNIT_FOREIGN);
          env.wait_cycles(random.range(200, 800));
          source.drop_home(host, UNIT_FOREIGN);
          command(EXTCMD_REASSIGN, other, own_extent(other), 1'b0);
          warm(other, UNIT_OWN);
        end
        1: begin
          source.drop_home(host, UNIT_OWN);
          command(EXTCMD_RELEASE, host, own_extent(host), 1'b0);
          env.wait_cycles(random.range(50, 400));
          add_extent(host, own_extent(host));
          warm(host, UNIT_OWN);
        end
        2: begin
          // The clear slot of the own extent goes to the free extent
          source.drop_home(host, UNIT_OWN);
          command(EXTCMD_RELEASE, host, own_extent(host), 1'b0);
          add_extent(host, free_extent(host));
          warm(host, UNIT_FREE);
          env.wait_cycles(random.range(200, 800));
          source.drop_home(host, UNIT_FREE);
          command(EXTCMD_RELEASE, host, free_extent(host), 1'b0);
          add_extent(host, own_extent(host));
          warm(host, UNIT_OWN);
        end
        3: port_reset(host);
        4: begin
          source.drop_home(host, UNIT_OWN);
          fork
            command(EXTCMD_RELEASE, host, own_extent(host), 1'b0);
            begin
              env.wait_cycles(random.range(0, 8));
              port_reset(host);
            end
          join
          add_extent(host, own_extent(host));
          warm(host, UNIT_OWN);
        end
        5: scrub_change();
        default: begin
          // Every other ECC event goes to the lowest owned extent with a
          // short scrub interval, where the walker is most likely to be
          ecc_event(event_count[choice] % 2 == 1 ? mem(0) : host, event_count[choice] % 2 == 1);
        end
      endcase
      env.fw.check_extent(own_extent(host));
      env.fw.check_extent(own_extent(other));
    endtask

    virtual task run();
      int order[$];
      int rounds;
      int swap;
      int value;
      int lanes;

      // Each event once per pass, in an order drawn for the pass
      rounds = plusarg_int("rounds", 2 * EVENTS);
      for (int pass = 0; pass < rounds; pass += EVENTS) begin
        int first;
        first = order.size();
        for (int round = pass; round < rounds && round < pass + EVENTS; round++) begin
          order.push_back(round % EVENTS);
        end
        for (int index = order.size() - 1; index > first; index--) begin
          swap         = random.range(first, index);
          value        = order[index];
          order[index] = order[swap];
          order[swap]  = value;
        end
      end

      use_setup();
      env.bring_up();
      dram_ce_base  = dram_ce();
      dram_ue_base  = dram_ue();
      scrub_ce_seen = 0;
      scrub_ue_seen = 0;
      env.apb.write(REG_INT_MASK, (32'(1) << INT_CE) | (32'(1) << INT_UE));
      scrub_change();
      use_traffic();
      warming = 0;
      foreach (env.mem_hosts[index]) begin
        automatic int host = mem(index);
        warming++;
        fork
          begin
            warm(host, UNIT_OWN);
            warming--;
          end
        join_none
      end
      while (warming != 0) env.wait_cycles(8);

      foreach (order[round]) begin
        env.wait_cycles(random.range(200, 600));
        if (random.chance(40)) env.ctl.temp_hot = 2'(random.range(0, 3));
        one_event(round, order[round]);
      end
      env.wait_cycles(1000);
      check_error_books("after the last round");
      for (int port = 0; port < env.ports; port++) traffic[port].remaining = 0;
      env.apb.write(REG_SCRUB_CTRL, 32'h0);
      env.ctl.temp_hot = 2'b00;
      epm_log::info($sformatf("%0d rounds: %0d moves, %0d Release and Add, %0d with a free extent between, %0d port resets, %0d port resets in a Release, %0d scrub changes, %0d ECC events; %s refresh",
                              rounds, event_count[0], event_count[1], event_count[2], event_count[3],
                              event_count[4], event_count[5], event_count[6],
                              env.setup.refresh.same_bank ? "same-bank" : "all-bank"));
      epm_log::info($sformatf("ECC: %0d CE and %0d UE lines planted, %0d CE and %0d UE detections (%0d and %0d by scrub, in %0d events), %0d poisoned responses",
                              planted_ce, planted_ue, detected_ce, detected_ue, detected_scrub_ce,
                              detected_scrub_ue, ecc_events_with_scrub, poisoned_responses));
      for (int port = 0; port < env.ports; port++) begin
        lanes = env.agents[port].lanes;
        for (int lane = 0; lane < lanes; lane++) begin
          epm_log::info($sformatf("port %0d lane %0d: %0d requests from the random stream", port,
                                  lane, traffic[port].lane_sent[lane]));
        end
      end
      for (int host = 0; host < env.hosts; host++) begin
        if (env.sb.host_answered[host] == 0) continue;
        epm_log::info($sformatf("host %0d: %0d requests from the random stream, %0d responses",
                                host, traffic[env.agent_of(host).port].host_sent[host],
                                env.sb.host_answered[host]));
      end
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Sparse traffic under random QoS commits
  // ==========================================================================

  // Offsets of a pool arrival from a COMMIT, in core cycles from the first
  // cycle of its access phase
  localparam int OFFSET_FIRST = -2;
  localparam int OFFSET_LAST  = 6;
  localparam int OFFSETS      = OFFSET_LAST - OFFSET_FIRST + 1;

  // A request is written into the ingress pool in the core cycle that
  // begins at the fifth core edge after the first host edge after the one
  // that samples it (specification, section 10).
  localparam int POOL_CORE_EDGES = 5;

  // Settings of a COMMIT govern admission from the second cycle after its
  // access phase (specification, section 12.1).
  localparam int COMMIT_EFFECT_CYCLES = 2;

  // The host sees an admitted request's response at least this many core
  // cycles after its admission cycle begins: that cycle itself, 2.4 cycles
  // of crossing and the host cycle in which the response is presented.
  localparam real ADMIT_SEEN_CYCLES = 4.0;

  // A request credit enters the return FIFO three cycles after a read that
  // skips stage A arrives, and five or more after a request that waits in
  // the pool (specification, sections 10 and 12.4).
  localparam int CREDIT_BYPASS_CYCLES = 3;
  localparam int CREDIT_POOLED_CYCLES = 5;

  // Testbench limit on the life of a request whose host was neither capped
  // nor held to a read limit of 0 meanwhile. The specification gives no
  // such bound, and sparse traffic answers in a few hundred cycles.
  localparam int HOLD_LIMIT_CYCLES = 20000;

  // Core cycles allowed for the drain after the last COMMIT
  localparam int DRAIN_LIMIT_CYCLES = 60000;

  // Switched build: hosts without traffic keep a small read limit, so that
  // the limits of all hosts stay within the specified 256.
  localparam int SW_IDLE_READ_LIMIT = 4;

  // Tolerance when two simulation times name the same clock edge
  localparam realtime EDGE_SLACK_PS = 10.0;

  // One request of the sparse stream and its pool arrival
  class epm_sparse_req;
    epm_host_req req;
    int          host;
    bit          planned;
    int          edges;
    realtime     arrival;
    bit          idle;

    function new(input epm_host_req req, input int host, input bit planned);
      this.req     = req;
      this.host    = host;
      this.planned = planned;
      edges        = 0;
      arrival      = NEVER;
      idle         = 1'b0;
    endfunction
  endclass

  // QoS settings of every host from one COMMIT on
  class epm_commit_rec;
    realtime       at;
    bit            shot;
    epm_qos_host_t qos     [MAX_HOSTS];
    bit            lowered [MAX_HOSTS];

    // First cycle in which admission uses these settings
    function realtime effect();
      return at + COMMIT_EFFECT_CYCLES * CORE_PERIOD_PS;
    endfunction
  endclass

  // A request of the class and opcode given may not be admitted under qos
  function automatic bit qos_blocks(input epm_qos_host_t qos, input epm_class_e cls,
                                    input logic [OPC_W-1:0] opcode);
    if (cls == CLASS_BW && qos.cap_mode && qos.token_depth == 0) return 1'b1;
    return opcode == OPC_READ && qos.read_limit == 0;
  endfunction

  // ==========================================================================
  // Sparse request source
  // ==========================================================================

  // Each host starts a request, or now and then a short burst, with a small
  // chance in every host cycle of every lane. A request goes out only while
  // its host holds a credit of its class, so that a host held by its bucket
  // never blocks a lane. A planned request goes out in one given host cycle
  // or not at all.
  class epm_sparse_source extends epm_host_source;
    epm_host_agent agent;
    epm_random     random;
    int            hosts      [$];
    bit            active;
    int            permille;
    int            burst_percent;
    int            read_percent;
    int            lat_percent;
    int            region     [MAX_HOSTS];
    int            burst_left [MAX_HOSTS];
    epm_haddr_t    hot        [MAX_HOSTS][$];
    realtime       quiet_until;

    epm_host_req   plan;
    int            plan_host;
    int            plan_lane;
    realtime       plan_at;
    int            plans_sent;
    int            plans_missed;

    epm_sparse_req handed     [$];

    function new(input epm_host_agent agent, input logic [31:0] salt);
      this.agent    = agent;
      random        = new(salt);
      active        = 1'b0;
      permille      = 10;
      burst_percent = 10;
      read_percent  = 60;
      lat_percent   = 25;
      quiet_until   = 0.0;
      plan          = null;
      plans_sent    = 0;
      plans_missed  = 0;
      foreach (burst_left[host]) begin
        burst_left[host] = 0;
        region[host]     = 0;
      end
    endfunction

    function void add(input int host, input int region_number, input int hot_lines);
      hosts.push_back(host);
      region[host] = region_number;
      for (int index = 0; index < hot_lines; index++) begin
        hot[host].push_back(haddr_make(UNIT_OWN, region_number, random.range(0, 1023)));
      end
    endfunction

    virtual function int pending();
      return active ? 1 : 0;
    endfunction

    function epm_haddr_t line(input int host);
      if (random.chance(20)) return hot[host][random.range(0, hot[host].size() - 1)];
      return haddr_make(UNIT_OWN, region[host], random.range(0, 1023));
    endfunction

    function epm_host_req make(input int host, input logic [OPC_W-1:0] opcode,
                               input epm_class_e cls);
      epm_host_req req;
      req      = new(opcode, cls, line(host), opcode == OPC_WRITE ? random.line() : '0);
      req.host = epm_host_t'(host);
      return req;
    endfunction

    local function epm_host_req hand(input epm_host_req req, input int host, input bit planned);
      epm_sparse_req item;
      item = new(req, host, planned);
      handed.push_back(item);
      return req;
    endfunction

    virtual function epm_host_req next(input int lane, input realtime now);
      epm_host_req req;
      int          host;
      int          first;
      bit          plan_cycle;
      if (!active) return null;

      // Planned request, in its own host cycle only
      plan_cycle = plan != null && now > plan_at - EDGE_SLACK_PS && now < plan_at + EDGE_SLACK_PS;
      if (plan != null && now >= plan_at + EDGE_SLACK_PS) begin
        plan = null;
        plans_missed++;
      end
      if (plan_cycle && lane == plan_lane) begin
        req  = plan;
        plan = null;
        if (agent.credits[plan_host][int'(req.cls)] == 0) begin
          plans_missed++;
          return null;
        end
        plans_sent++;
        return hand(req, plan_host, 1'b1);
      end
      if (now < quiet_until) return null;

      // Random requests and bursts
      first = random.range(0, hosts.size() - 1);
      for (int step = 0; step < hosts.size(); step++) begin
        host = hosts[(first + step) % hosts.size()];
        if (plan_cycle && host == plan_host) continue;
        if (burst_left[host] == 0) begin
          if (random.range(0, 999) >= permille) continue;
          burst_left[host] = random.chance(burst_percent) ? random.range(2, 8) : 1;
        end
        req = make(host, random.chance(read_percent) ? OPC_READ : OPC_WRITE,
                   random.chance(lat_percent) ? CLASS_LAT : CLASS_BW);
        if (agent.credits[host][int'(req.cls)] == 0) continue;
        burst_left[host]--;
        return hand(req, host, 1'b0);
      end
      return null;
    endfunction
  endclass

  // ==========================================================================
  // Random COMMITs under sparse traffic
  // ==========================================================================

  // Two to four hosts send sparse reads and writes of both classes, with
  // short bursts, so that requests often reach an empty controller and skip
  // stage A. Meanwhile the QoS shadow registers of random hosts are changed
  // and committed at random times: DEPTH and RATE raised and lowered (0 and
  // 1 line and RATE 0 included), CAP_MODE set and cleared and READ_LIMIT
  // changed. Every other event is a shot: the settings of every host are
  // first committed with tokens to spare, then one host's DEPTH is lowered
  // by a COMMIT placed so that a planned bandwidth-class request of that host
  // reaches the pool a chosen number of cycles after the access phase, most
  // often after a quiet spell in which the controller empties.
  //
  // Besides the scoreboard, the test checks that no bandwidth-class request
  // that reaches the pool while its host is capped with a DEPTH of 0, and no
  // read that reaches it while READ_LIMIT is 0, is answered before a later
  // COMMIT lifts that setting, and that no request of a host that stayed
  // uncapped and unlimited is held past HOLD_LIMIT_CYCLES. The run ends with
  // a COMMIT that uncaps every host, then drains.
  class epm_test_commit_sparse extends epm_test;
    epm_sparse_source sources [DIRECT_PORTS];
    int               hosts   [$];
    epm_qos_host_t    live    [MAX_HOSTS];
    epm_commit_rec    commits [$];
    epm_sparse_req    pending [$];
    epm_sparse_req    arrived [$];
    bit               trace;

    // ---- Statistics ----
    int               shots;
    int               shots_late;
    int               lowering_commits;
    int               blocked_checked;
    int               held_checked;

    function new(input epm_env env);
      super.new(env);
      trace            = $test$plusargs("commit_trace");
      shots            = 0;
      shots_late       = 0;
      lowering_commits = 0;
      blocked_checked  = 0;
      held_checked     = 0;
    endfunction

    function epm_sparse_source source_of(input int host);
      return sources[env.agent_of(host).port];
    endfunction

    // ========================================================================
    // Setup and traffic
    // ========================================================================

    function void pick_hosts();
      int choices[$];
      int count;
      int index;
      choices = env.mem_hosts;
      count   = random.range(2, 4);
      while (hosts.size() < count) begin
        index = random.range(0, choices.size() - 1);
        hosts.push_back(choices[index]);
        choices.delete(index);
      end
      hosts.sort();
    endfunction

    function bit has_traffic(input int host);
      foreach (hosts[index]) if (hosts[index] == host) return 1'b1;
      return 1'b0;
    endfunction

    function void use_setup();
      env.setup.refresh.same_bank = random.chance(50);
      if (!env.switched) return;
      for (int host = 0; host < env.hosts; host++) begin
        if (!has_traffic(host)) env.setup.host[host].qos.read_limit = 9'(SW_IDLE_READ_LIMIT);
      end
    endfunction

    function void use_sources();
      int port;
      for (port = 0; port < env.ports; port++) begin
        sources[port]               = new(env.agents[port], 32'(16 + port));
        sources[port].permille      = random.range(4, 12);
        sources[port].burst_percent = random.range(5, 20);
        sources[port].read_percent  = random.range(50, 75);
        sources[port].lat_percent   = random.range(15, 35);
        env.agents[port].source     = sources[port];
        env.agents[port].knobs.rsp_slots     = random.range(8, 24);
        env.agents[port].knobs.hold_max      = random.range(0, 4);
        env.agents[port].log_returns         = 1'b1;
      end
      foreach (hosts[index]) begin
        source_of(hosts[index]).add(hosts[index], random.range(0, 15), random.range(4, 12));
      end
    endfunction

    // One write to each host's region, so that its demand clear has run
    // before the sparse traffic starts and no later write parks.
    task warm();
      epm_host_req      writes[$];
      epm_host_req      req;
      epm_host_agent    agent;
      epm_sparse_source source;
      foreach (hosts[index]) begin
        source   = source_of(hosts[index]);
        agent    = env.agent_of(hosts[index]);
        req      = source.make(hosts[index], OPC_WRITE, CLASS_BW);
        req.lane = env.lane_of(hosts[index]);
        agent.urgent.push_back(req);
        writes.push_back(req);
      end
      foreach (writes[index]) wait_answer(writes[index], 40000);
    endtask

    function void traffic_on(input bit on);
      for (int port = 0; port < env.ports; port++) sources[port].active = on;
    endfunction

    function void traffic_quiet(input realtime resume_at);
      for (int port = 0; port < env.ports; port++) sources[port].quiet_until = resume_at;
    endfunction

    // ========================================================================
    // Pool arrivals
    // ========================================================================

    // Counts core edges behind every request sent, and records its arrival
    // with whether any other request was in flight at that edge.
    task monitor();
      epm_sparse_req item;
      realtime       now;
      forever begin
        @(env.ctl.core_cb);
        now = $realtime;
        for (int port = 0; port < env.ports; port++) begin
          while (sources[port].handed.size() != 0) pending.push_back(sources[port].handed.pop_front());
        end
        for (int index = 0; index < pending.size();) begin
          item = pending[index];
          if (item.req.port >= 0 && now > item.req.sent + 2.0 * HOST_PERIOD_PS) item.edges++;
          if (item.edges == POOL_CORE_EDGES) begin
            item.arrival = now;
            item.idle    = env.sb.outstanding <= 1;
            if (trace) begin
              epm_log::info($sformatf("arrival of %s%s%s", item.req.text(),
                                      item.planned ? ", planned" : "", item.idle ? ", idle" : ""));
            end
            arrived.push_back(item);
            pending.delete(index);
          end else begin
            index++;
          end
        end
      end
    endtask

    // ========================================================================
    // QoS settings
    // ========================================================================

    function int pick_depth();
      case (random.range(0, 9))
        0, 1:    return 0;
        2, 3:    return 1;
        4:       return 2;
        5, 6:    return random.range(3, 16);
        7:       return 64;
        8:       return random.range(17, 128);
        default: return random.range(129, 1024);
      endcase
    endfunction

    function int pick_rate();
      case (random.range(0, 9))
        0, 1:    return 0;
        2:       return 1;
        3:       return random.range(2, 15);
        4, 5:    return random.range(16, 255);
        6:       return 256;
        7:       return random.range(257, 4096);
        8:       return 65535;
        default: return random.range(0, 65535);
      endcase
    endfunction

    // Switched limits of the traffic hosts sum to at most 192, beside the
    // others' SW_IDLE_READ_LIMIT each
    function int pick_read_limit(input bit nonzero);
      int limit;
      case (random.range(0, 7))
        0:       limit = 0;
        1:       limit = 1;
        2:       limit = 2;
        3:       limit = random.range(3, 8);
        4:       limit = 16;
        5:       limit = random.range(9, 48);
        default: limit = env.switched ? 48 : 128;
      endcase
      if (nonzero && limit == 0) limit = 1;
      return limit;
    endfunction

    function epm_qos_host_t random_qos(input epm_qos_host_t qos);
      if (random.chance(60)) qos.token_depth = 16'(pick_depth());
      if (random.chance(60)) qos.token_rate = 16'(pick_rate());
      if (random.chance(40)) qos.cap_mode = random.chance(45);
      if (random.chance(25)) qos.read_limit = 9'(pick_read_limit(1'b0));
      return qos;
    endfunction

    // Writes the shadow registers whose fields change
    task shadow(input int host, input epm_qos_host_t qos);
      epm_qos_host_t old;
      old = env.fw.shadow_qos[host];
      if (qos.cap_mode != old.cap_mode || qos.lat_enable != old.lat_enable) begin
        env.apb.write(qos_addr(host, QOS_CTRL_OFS), {30'h0, qos.cap_mode, qos.lat_enable});
      end
      if (qos.token_depth != old.token_depth || qos.token_rate != old.token_rate) begin
        env.apb.write(qos_addr(host, QOS_TOKEN_OFS), {qos.token_depth, qos.token_rate});
      end
      if (qos.read_limit != old.read_limit) begin
        env.apb.write(qos_addr(host, QOS_LIMIT_OFS), {23'h0, qos.read_limit});
      end
      env.fw.shadow_qos[host] = qos;
    endtask

    // COMMIT from the next core edge. Its access phase begins at the edge
    // after, and the write completes in that cycle.
    task commit(input bit shot);
      epm_commit_rec record;
      bit            lowered;
      @(env.ctl.core_cb);
      record      = new();
      record.at   = $realtime + CORE_PERIOD_PS;
      record.shot = shot;
      lowered     = 1'b0;
      for (int host = 0; host < MAX_HOSTS; host++) begin
        record.qos[host]     = env.fw.shadow_qos[host];
        record.lowered[host] = env.fw.shadow_qos[host].token_depth < live[host].token_depth;
        lowered |= record.lowered[host];
      end
      env.fw.commit();
      if (env.apb.last_waits != 1) begin
        epm_log::error($sformatf("COMMIT took %0d access cycles, expected 1", env.apb.last_waits));
      end
      if (trace) begin
        foreach (hosts[index]) begin
          epm_log::info($sformatf("COMMIT access phase at %0t: host %0d DEPTH %0d to %0d, RATE %0d, CAP_MODE %0d, READ_LIMIT %0d",
                                  record.at, hosts[index], live[hosts[index]].token_depth,
                                  record.qos[hosts[index]].token_depth,
                                  record.qos[hosts[index]].token_rate,
                                  record.qos[hosts[index]].cap_mode,
                                  record.qos[hosts[index]].read_limit));
        end
      end
      foreach (live[host]) live[host] = record.qos[host];
      if (lowered) lowering_commits++;
      commits.push_back(record);
    endtask

    // ========================================================================
    // Events
    // ========================================================================

    task random_commit();
      int count;
      int host;
      count = random.range(1, hosts.size());
      for (int index = 0; index < count; index++) begin
        host = hosts[random.range(0, hosts.size() - 1)];
        shadow(host, random_qos(env.fw.shadow_qos[host]));
      end
      env.wait_cycles(random.range(0, 20));
      commit(1'b0);
      env.wait_cycles(random.range(5, 60));
    endtask

    // Offset of the planned arrival from the access phase
    function int pick_offset();
      if (random.chance(75)) return random.range(1, 3);
      return random.range(OFFSET_FIRST, OFFSET_LAST);
    endfunction

    task shot();
      epm_qos_host_t    qos;
      epm_sparse_source source;
      epm_host_agent    agent;
      epm_host_req      req;
      int               host;
      int               offset;
      int               refill;
      int               edges;
      bit               quiet;
      realtime          now;
      realtime          send_at;
      realtime          arrive_at;
      realtime          call_at;
      host   = hosts[random.range(0, hosts.size() - 1)];
      source = source_of(host);
      agent  = env.agent_of(host);
      quiet  = random.chance(70);
      shots++;

      // Tokens to spare for every host, so that held requests leave the pool
      refill = 0;
      foreach (hosts[index]) begin
        qos             = env.fw.shadow_qos[hosts[index]];
        qos.token_depth = 16'(random.range(2, 16));
        qos.token_rate  = 16'(random.range(256, 2048));
        qos.cap_mode    = random.chance(50);
        if (qos.read_limit == 0) qos.read_limit = 9'(pick_read_limit(1'b1));
        shadow(hosts[index], qos);
        if ((int'(qos.token_depth) * LINE_TOKENS) / int'(qos.token_rate) + 1 > refill) begin
          refill = (int'(qos.token_depth) * LINE_TOKENS) / int'(qos.token_rate) + 1;
        end
      end
      commit(1'b0);
      if (quiet) traffic_quiet(NEVER);
      env.wait_cycles(refill + random.range(10, 40));

      // A lower DEPTH for the host, maybe with other changes beside it
      qos = env.fw.shadow_qos[host];
      case (random.range(0, 9))
        0, 1, 2, 3: qos.token_depth = 16'd0;
        4, 5, 6:    qos.token_depth = 16'd1;
        default:    qos.token_depth = 16'(random.range(0, int'(qos.token_depth) - 1));
      endcase
      if (random.chance(70)) qos.token_rate = 16'(pick_rate());
      qos.cap_mode = random.chance(50);
      if (random.chance(20)) qos.read_limit = 9'(pick_read_limit(1'b0));
      shadow(host, qos);
      foreach (hosts[index]) begin
        if (hosts[index] != host && random.chance(30)) begin
          shadow(hosts[index], random_qos(env.fw.shadow_qos[hosts[index]]));
        end
      end

      // Planned request: sent at a host edge two to three host cycles ahead,
      // and the COMMIT started two edges before its access phase
      @(env.ctl.core_cb);
      now       = $realtime;
      offset    = pick_offset();
      send_at   = agent.cycle_start + HOST_PERIOD_PS *
                  $ceil((now + 2.0 * HOST_PERIOD_PS - agent.cycle_start) / HOST_PERIOD_PS);
      edges     = int'($floor((send_at + 2.0 * HOST_PERIOD_PS - now) / CORE_PERIOD_PS)) + 1;
      arrive_at = now + (edges + POOL_CORE_EDGES - 1) * CORE_PERIOD_PS;
      call_at   = arrive_at - (offset + 1) * CORE_PERIOD_PS;
      req       = source.make(host, random.chance(85) ? OPC_READ : OPC_WRITE, CLASS_BW);
      source.plan      = req;
      source.plan_host = host;
      source.plan_lane = random.range(0, agent.lanes - 1);
      source.plan_at   = send_at;
      if (quiet) traffic_quiet(send_at);
      while ($realtime < call_at - 1.5 * CORE_PERIOD_PS) @(env.ctl.core_cb);
      commit(1'b1);
      if (commits[$].at > call_at + 1.5 * CORE_PERIOD_PS) shots_late++;
      if (trace) begin
        epm_log::info($sformatf("shot on host %0d: DEPTH %0d RATE %0d CAP_MODE %0d READ_LIMIT %0d, %s planned at offset %0d",
                                host, qos.token_depth, qos.token_rate, qos.cap_mode, qos.read_limit,
                                req.opcode == OPC_READ ? "read" : "write", offset));
      end
      env.wait_cycles(random.range(10, 60));
    endtask

    // ========================================================================
    // Checks after the drain
    // ========================================================================

    // Index of the last COMMIT whose settings govern an arrival
    function int commit_of(input realtime at);
      int low;
      int high;
      int middle;
      low  = 0;
      high = commits.size() - 1;
      while (low < high) begin
        middle = (low + high + 1) / 2;
        if (commits[middle].effect() <= at + EDGE_SLACK_PS) low = middle;
        else high = middle - 1;
      end
      return low;
    endfunction

    // An answered request must not have been admitted under settings that
    // hold it: its admission falls after its arrival, and before the host
    // saw the answer by ADMIT_SEEN_CYCLES.
    function void check_blocked(input epm_sparse_req item);
      int      first;
      int      last;
      realtime lifted;
      first = commit_of(item.arrival);
      if (!qos_blocks(commits[first].qos[item.host], item.req.cls, item.req.opcode)) return;
      blocked_checked++;
      lifted = NEVER;
      for (last = first + 1; last < commits.size(); last++) begin
        if (!qos_blocks(commits[last].qos[item.host], item.req.cls, item.req.opcode)) begin
          lifted = commits[last].effect();
          break;
        end
      end
      if (item.req.answered - ADMIT_SEEN_CYCLES * CORE_PERIOD_PS <= lifted) begin
        epm_log::error($sformatf(
                       "%s reached the pool at %0t, %0d cycles after the COMMIT at %0t (CAP_MODE %0d, DEPTH %0d, READ_LIMIT %0d), and was answered OK at %0t, before the settings that hold it were lifted at %0t",
                       item.req.text(), item.arrival,
                       int'($floor((item.arrival - commits[first].at) / CORE_PERIOD_PS + 0.5)),
                       commits[first].at, commits[first].qos[item.host].cap_mode,
                       commits[first].qos[item.host].token_depth,
                       commits[first].qos[item.host].read_limit, item.req.answered, lifted));
      end
    endfunction

    // A request of a host that was neither capped nor held to a read limit
    // of 0 from its arrival to its answer
    function void check_held(input epm_sparse_req item);
      int first;
      first = commit_of(item.arrival);
      for (int index = first; index < commits.size(); index++) begin
        if (index > first && commits[index].effect() > item.req.answered) break;
        if (commits[index].qos[item.host].cap_mode || commits[index].qos[item.host].read_limit == 0) begin
          return;
        end
      end
      held_checked++;
      if (item.req.answered - item.req.sent > HOLD_LIMIT_CYCLES * CORE_PERIOD_PS) begin
        epm_log::error($sformatf("%s of a host without a cap or a zero read limit took %0t",
                                 item.req.text(), item.req.answered - item.req.sent));
      end
    endfunction

    task check_requests();
      foreach (arrived[index]) begin
        if (arrived[index].req.answered == 0.0) begin
          epm_log::error($sformatf("%s was never answered", arrived[index].req.text()));
          continue;
        end
        if (arrived[index].req.rsp_status != STS_OK) begin
          epm_log::error($sformatf("%s answered %s", arrived[index].req.text(),
                                   arrived[index].req.rsp_status.name()));
          continue;
        end
        check_blocked(arrived[index]);
        check_held(arrived[index]);
      end
      if (pending.size() != 0) begin
        epm_log::error($sformatf("%0d requests never reached the pool by the testbench's count",
                                 pending.size()));
      end
    endtask

    // ========================================================================
    // Measurements
    // ========================================================================

    // Host edge in which a credit that enters the return FIFO in the cycle
    // starting at a given time is taken by the agent: the third host edge
    // after that cycle ends begins the host cycle that presents it, and the
    // agent samples it at the edge after.
    static function realtime credit_seen(input realtime sent, input realtime cycle_start);
      realtime cycle_end;
      cycle_end = cycle_start + CORE_PERIOD_PS;
      return sent + HOST_PERIOD_PS * ($floor((cycle_end - sent) / HOST_PERIOD_PS) + 4.0);
    endfunction

    // Whether each idle arrival skipped stage A, from the time its credit
    // came back: 0 skipped, 1 waited in the pool, 2 too early, 3 between
    task classify_bypass(ref int kind[$]);
      int      next_return[MAX_HOSTS][2];
      int      host;
      int      cls;
      realtime seen;
      realtime bypass_at;
      realtime pooled_at;
      epm_host_agent agent;
      foreach (next_return[index, cls_index]) next_return[index][cls_index] = 0;
      kind.delete();
      foreach (arrived[index]) begin
        kind.push_back(-1);
        if (!arrived[index].idle) continue;
        host  = arrived[index].host;
        cls   = int'(arrived[index].req.cls);
        agent = env.agent_of(host);
        while (next_return[host][cls] < agent.returns[host][cls].size() &&
               agent.returns[host][cls][next_return[host][cls]] <= arrived[index].arrival) begin
          next_return[host][cls]++;
        end
        if (next_return[host][cls] >= agent.returns[host][cls].size()) continue;
        seen      = agent.returns[host][cls][next_return[host][cls]];
        bypass_at = credit_seen(arrived[index].req.sent,
                                arrived[index].arrival + CREDIT_BYPASS_CYCLES * CORE_PERIOD_PS);
        pooled_at = credit_seen(arrived[index].req.sent,
                                arrived[index].arrival + CREDIT_POOLED_CYCLES * CORE_PERIOD_PS);
        if (seen > bypass_at - EDGE_SLACK_PS && seen < bypass_at + EDGE_SLACK_PS) kind[index] = 0;
        else if (seen > pooled_at - EDGE_SLACK_PS) kind[index] = 1;
        else if (seen < bypass_at) kind[index] = 2;
        else kind[index] = 3;
      end
    endtask

    // Arrivals of the host whose DEPTH a COMMIT lowered, by offset from its
    // access phase
    task report_offsets();
      int kind[$];
      int bw_reads [OFFSETS];
      int bw_idle  [OFFSETS];
      int bw_bypass[OFFSETS];
      int bw_writes[OFFSETS];
      int lat_reads[OFFSETS];
      int planned  [OFFSETS];
      int outcome  [2][4];
      int first;
      int offset;
      int slot;
      int planned_sent;
      int planned_missed;
      string line;
      classify_bypass(kind);
      foreach (bw_reads[index]) begin
        bw_reads[index]  = 0;
        bw_idle[index]   = 0;
        bw_bypass[index] = 0;
        bw_writes[index] = 0;
        lat_reads[index] = 0;
        planned[index]   = 0;
      end
      foreach (outcome[op, index]) outcome[op][index] = 0;
      foreach (arrived[index]) begin
        if (kind[index] >= 0) outcome[arrived[index].req.opcode == OPC_READ ? 0 : 1][kind[index]]++;
      end

      first = 0;
      foreach (commits[number]) begin
        while (first < arrived.size() &&
               arrived[first].arrival < commits[number].at + (OFFSET_FIRST - 1) * CORE_PERIOD_PS) begin
          first++;
        end
        for (int index = first; index < arrived.size(); index++) begin
          offset = int'($floor((arrived[index].arrival - commits[number].at) / CORE_PERIOD_PS + 0.5));
          if (offset > OFFSET_LAST) break;
          if (offset < OFFSET_FIRST || !commits[number].lowered[arrived[index].host]) continue;
          slot = offset - OFFSET_FIRST;
          if (arrived[index].req.cls == CLASS_LAT) begin
            if (arrived[index].req.opcode == OPC_READ) lat_reads[slot]++;
            continue;
          end
          if (arrived[index].req.opcode == OPC_WRITE) begin
            bw_writes[slot]++;
            continue;
          end
          bw_reads[slot]++;
          if (arrived[index].idle) bw_idle[slot]++;
          if (kind[index] == 0) bw_bypass[slot]++;
          if (arrived[index].planned) planned[slot]++;
        end
      end

      planned_sent   = 0;
      planned_missed = 0;
      for (int port = 0; port < env.ports; port++) begin
        planned_sent   += sources[port].plans_sent;
        planned_missed += sources[port].plans_missed;
      end
      epm_log::info($sformatf("%0d COMMITs, %0d of them lowering a DEPTH, %0d shots (%0d planned requests sent, %0d missed for want of a credit, %0d COMMITs late)",
                              commits.size() - 1, lowering_commits, shots, planned_sent,
                              planned_missed, shots_late));
      epm_log::info($sformatf("%0d requests reached the pool, %0d with no other request in flight",
                              arrived.size(), count_idle()));
      epm_log::info($sformatf("idle arrivals by credit return: reads %0d skipped stage A, %0d waited in the pool, %0d too early, %0d between; writes %0d, %0d, %0d, %0d",
                              outcome[0][0], outcome[0][1], outcome[0][2], outcome[0][3],
                              outcome[1][0], outcome[1][1], outcome[1][2], outcome[1][3]));
      epm_log::info("arrivals of the host after a COMMIT that lowered its DEPTH, by offset in core cycles from the access phase:");
      epm_log::info("  offset   bw reads   idle   skipped A   planned   bw writes   lat reads");
      for (int index = 0; index < OFFSETS; index++) begin
        line = $sformatf("  %6d   %8d   %4d   %9d   %7d   %9d   %9d", index + OFFSET_FIRST,
                         bw_reads[index], bw_idle[index], bw_bypass[index], planned[index],
                         bw_writes[index], lat_reads[index]);
        epm_log::info(line);
      end
      epm_log::info($sformatf("%0d answered requests checked against a cap with DEPTH 0 or a READ_LIMIT of 0, %0d against the hold limit",
                              blocked_checked, held_checked));
    endtask

    function int count_idle();
      int count = 0;
      foreach (arrived[index]) if (arrived[index].idle) count++;
      return count;
    endfunction

    // ========================================================================
    // Run
    // ========================================================================

    virtual task run();
      epm_commit_rec first;
      int            events;
      epm_qos_host_t qos;

      pick_hosts();
      use_setup();
      env.bring_up();
      foreach (live[host]) live[host] = env.fw.shadow_qos[host];
      first    = new();
      first.at = 0.0;
      foreach (live[host]) begin
        first.qos[host]     = live[host];
        first.lowered[host] = 1'b0;
      end
      commits.push_back(first);
      use_sources();
      warm();
      fork
        monitor();
      join_none
      traffic_on(1'b1);
      epm_log::info($sformatf("traffic hosts %p, %s refresh", hosts,
                              env.setup.refresh.same_bank ? "same-bank" : "all-bank"));

      events = plusarg_int("events", 500);
      for (int round = 0; round < events; round++) begin
        if (random.chance(50)) shot();
        else random_commit();
        if (round % 100 == 99) begin
          epm_log::info($sformatf("event %0d: %0d COMMITs, %0d requests answered", round + 1,
                                  commits.size() - 1, env.sb.answered));
        end
      end

      // Every host uncapped, then the drain
      foreach (hosts[index]) begin
        qos             = env.fw.shadow_qos[hosts[index]];
        qos.cap_mode    = 1'b0;
        qos.token_depth = 16'd64;
        qos.token_rate  = 16'd256;
        qos.read_limit  = env.setup.host[hosts[index]].qos.read_limit;
        shadow(hosts[index], qos);
      end
      commit(1'b0);
      traffic_on(1'b0);
      env.wait_quiet(DRAIN_LIMIT_CYCLES);
      env.wait_cycles(64);
      check_requests();
      report_offsets();
      env.finish();
    endtask
  endclass

  // ==========================================================================
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_stress        stress;
    epm_test_commit_sparse commit_sparse;
    case (name)
      "stress": begin
        stress = new(env);
        return stress;
      end
      "commit_sparse": begin
        commit_sparse = new(env);
        return commit_sparse;
      end
      default: return null;
    endcase
  endfunction

endpackage
