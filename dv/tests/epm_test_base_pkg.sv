// ============================================================================
// epm_test_base_pkg.sv  Base class of the top-level tests
// ============================================================================

package epm_test_base_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_scoreboard_pkg::*;
  import epm_fw_cfg_pkg::*;
  import epm_host_agent_pkg::*;
  import epm_phy_monitor_pkg::*;
  import epm_env_pkg::*;

  localparam int STATUS_CLEARING = 12;

  // ==========================================================================
  // Base
  // ==========================================================================

  virtual class epm_test;
    epm_env          env;
    epm_random       random;
    epm_queue_source queue[DIRECT_PORTS];

    function new(input epm_env env);
      this.env = env;
      random   = new(32'h7E57);
    endfunction

    pure virtual task run();

    function void use_queues();
      for (int port = 0; port < env.ports; port++) begin
        queue[port]             = new();
        env.agents[port].source = queue[port];
      end
    endfunction

    // Host that owns memory, by position
    function int mem(input int index);
      return env.mem_hosts[index % env.mem_hosts.size()];
    endfunction

    function epm_host_req send(input int host, input logic [OPC_W-1:0] opcode,
                               input epm_class_e cls, input epm_haddr_t addr);
      epm_host_req req;
      req      = new(opcode, cls, addr, opcode == OPC_WRITE ? random.line() : '0);
      req.host = epm_host_t'(host);
      queue[env.agent_of(host).port].push(env.lane_of(host), req);
      return req;
    endfunction

    function int host_of(input epm_host_req req);
      return env.switched ? int'(req.host) : req.port;
    endfunction

    function epm_haddr_t own_line(input int region, input int line);
      return haddr_make(UNIT_OWN, region, line);
    endfunction

    function epm_dline_t own_dline(input int host, input epm_haddr_t addr);
      return dline_make(epm_extent_id_t'(own_extent(host)), addr);
    endfunction

    // Host whose foreign range leads to a host's own extent
    function int foreign_of(input int host);
      foreach (env.mem_hosts[index]) if (env.next_mem_host(env.mem_hosts[index]) == host) begin
        return env.mem_hosts[index];
      end
      return -1;
    endfunction

    // Extent command written without waiting for its end
    task command_start(input epm_extcmd_e op, input int host, input int extent, input bit clear,
                       output epm_extres_e expected);
      epm_extcmd_t command;
      command.op     = op;
      command.clear  = clear;
      command.host   = epm_host_t'(host);
      command.extent = epm_extent_id_t'(extent);
      expected       = env.model.command_start(command, $realtime);
      env.apb.write(REG_EXT_CMD, {3'h0, clear, 1'b0, 3'(op), 4'h0, epm_host_t'(host), 7'h0,
                                  epm_extent_id_t'(extent)});
    endtask

    // Polls EXT_STATUS until the command ends; a command still busy after
    // the timeout is an error, and the wait goes on.
    task command_wait(input string what, input epm_extres_e expected, input int timeout_cycles,
                      output int waited);
      logic [31:0] status;
      epm_extres_e result;
      bit          late;
      realtime     start;
      start = $realtime;
      late  = 1'b0;
      do begin
        env.apb.read(REG_EXT_STATUS, status);
        waited = int'(($realtime - start) / CORE_PERIOD_PS);
        if (waited > timeout_cycles && !late) begin
          epm_log::error($sformatf("%s still busy after %0d cycles", what, waited));
          late = 1'b1;
        end
        if (waited > 20 * timeout_cycles + 100000) $fatal(1, "%s never finished", what);
      end while (status[0]);
      env.model.command_end($realtime);
      result = epm_extres_e'(status[7:4]);
      if (result != expected) begin
        epm_log::error($sformatf("%s: result %s, expected %s", what, result.name(),
                                 expected.name()));
      end
      epm_log::info($sformatf("%s ended after %0d cycles", what, waited));
    endtask

    task command(input epm_extcmd_e op, input int host, input int extent, input bit clear,
                 input int timeout_cycles = 20000);
      epm_extres_e expected;
      int          waited;
      command_start(op, host, extent, clear, expected);
      command_wait($sformatf("%s of extent %0d for host %0d", op.name(), extent, host), expected,
                   timeout_cycles, waited);
      env.fw.check_extent(extent);
    endtask

    task expect_clearing(input int busy, input string when);
      logic [31:0] status;
      env.apb.read(REG_STATUS, status);
      if ($countones(status[STATUS_CLEARING+:CLEAR_SLOTS]) != busy) begin
        epm_log::error($sformatf("STATUS.CLEARING 0x%0h %s, expected %0d busy slots",
                                 status[STATUS_CLEARING+:CLEAR_SLOTS], when, busy));
      end
    endtask

    function epm_apb_addr_t bin_addr(input int lane, input int host, input int bin);
      return REG_HIST_BASE + epm_apb_addr_t'(HIST_LANE_STRIDE * lane + HIST_HOST_STRIDE * host +
                                             4 * bin);
    endfunction

    // Wait until a queued request has been sent and answered
    task wait_answer(input epm_host_req req, input int timeout_cycles = 20000);
      int waited;
      waited = 0;
      while (req.port < 0 || req_item(req) != null) begin
        env.wait_cycles(1);
        waited++;
        if (waited > timeout_cycles) begin
          env.sb.in_flight_report();
          $fatal(1, "no answer to %s", req.text());
        end
      end
    endtask

    // Wait until the driver has sent a queued request
    task wait_sent(input epm_host_req req);
      int waited;
      waited = 0;
      while (req.port < 0) begin
        env.wait_cycles(1);
        waited++;
        if (waited > 20000) $fatal(1, "%s was never sent", req.text());
      end
    endtask

    function epm_pending req_item(input epm_host_req req);
      epm_pending item;
      item = env.sb.inflight[host_of(req)][req.tag];
      if (item != null && item.req == req) return item;
      return null;
    endfunction

    function realtime answer_time(input epm_host_req req);
      return env.sb.answered_at[host_of(req)][req.tag];
    endfunction

    task expect_counter(input epm_apb_addr_t addr, input int expected, input string what);
      int count;
      env.fw.read_counter(addr, count);
      epm_log::info($sformatf("%s counter: %0d, expected %0d", what, count, expected));
      if (count != expected) epm_log::error($sformatf("%s counter %0d, expected %0d", what, count,
                                                      expected));
    endtask

    task expect_interrupt(input int cause, input bit expected, input string what);
      logic [31:0] status;
      env.apb.read(REG_INT_STATUS, status);
      if (status[cause] != expected) begin
        epm_log::error($sformatf("INT_STATUS.%s is %0d, expected %0d", what, status[cause],
                                 expected));
      end
    endtask

    // Wait until a line's data bits have reached the DRAM model
    task wait_landed(input epm_dline_t dline, input epm_line_t value);
      int waited;
      waited = 0;
      while (burst_data(env.backdoor.peek(int'(dline_sc(dline)), dline_dram(dline))) != value) begin
        env.wait_cycles(16);
        waited += 16;
        if (waited > 20000) $fatal(1, "write to %s never reached the DRAM", dline_text(dline));
      end
    endtask
  endclass

endpackage
