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
