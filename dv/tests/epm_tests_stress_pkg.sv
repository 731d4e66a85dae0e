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
  // Selection
  // ==========================================================================

  function automatic epm_test make_test(input string name, input epm_env env);
    epm_test_stress stress;
    case (name)
      "stress": begin
        stress = new(env);
        return stress;
      end
      default: return null;
    endcase
  endfunction

endpackage
