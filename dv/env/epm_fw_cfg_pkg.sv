// ============================================================================
// epm_fw_cfg_pkg.sv  Firmware view: pool setup through the registers
// ============================================================================

package epm_fw_cfg_pkg;

  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;
  import epm_apb_agent_pkg::*;
  import epm_ddr5_ref_cfg::*;

  // ==========================================================================
  // Setup description
  // ==========================================================================

  class epm_host_setup;
    epm_range_t    ranges[RANGES];
    epm_qos_host_t qos;
    int            extents[$];

    function new();
      foreach (ranges[index]) ranges[index] = '0;
      qos.lat_enable  = 1'b1;
      qos.cap_mode    = 1'b0;
      qos.token_rate  = 16'd256;
      qos.token_depth = 16'd64;
      qos.read_limit  = RST_READ_LIMIT;
      qos.credits_lat = RST_CREDITS_LAT;
      qos.credits_bw  = RST_CREDITS_BW;
    endfunction

    function void set_range(input int number, input int base, input int count, input int extent);
      ranges[number].valid  = 1'b1;
      ranges[number].base   = HOST_EXT_W'(base);
      ranges[number].count  = EXT_COUNT_W'(count);
      ranges[number].extent = EXTENT_W'(extent);
    endfunction
  endclass

  class epm_pool_setup;
    int               hosts;
    epm_host_setup    host[MAX_HOSTS];
    epm_timing_t      timing;
    epm_refresh_cfg_t refresh;

    function new(input int hosts = DIRECT_PORTS);
      this.hosts = hosts;
      foreach (host[index]) host[index] = new();
      timing  = ref_timing();
      refresh = ref_refresh(1'b1);

      // Postponement at the register reset value, below the device limit
      refresh.postpone_max = RST_POSTPONE;
    endfunction
  endclass

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam int EXT_STATUS_BUSY    = 0;
  localparam int FWQ_STATUS_IDLE    = 8;
  localparam int FWQ_STATUS_OVERRUN = 9;

  function automatic epm_apb_addr_t range_addr(input int host, input int number);
    return REG_RANGE_BASE + epm_apb_addr_t'(RANGE_HOST_STRIDE * host + RANGE_STRIDE * number);
  endfunction

  function automatic epm_apb_addr_t qos_addr(input int host, input int offset);
    return REG_QOS_BASE + epm_apb_addr_t'(QOS_HOST_STRIDE * host + offset);
  endfunction

  function automatic epm_apb_addr_t fwq_addr(input int sc, input int offset);
    return REG_FWQ_BASE + epm_apb_addr_t'(FWQ_STRIDE * sc + offset);
  endfunction

  // ==========================================================================
  // Firmware
  // ==========================================================================

  class epm_firmware;
    epm_apb_agent  apb;
    epm_pool_model model;

    // Shadow copies, applied to the model at commit
    epm_range_t    shadow_range[MAX_HOSTS][RANGES];
    bit            shadow_lat  [MAX_HOSTS];
    epm_qos_host_t shadow_qos  [MAX_HOSTS];

    int            fwq_timeout;
    int            ext_timeout;

    // Start of the last CTRL.ENABLE write that set the bit
    realtime       enabled_at;

    function new(input epm_apb_agent apb, input epm_pool_model model);
      this.apb    = apb;
      this.model  = model;
      fwq_timeout = 20000;
      ext_timeout = 20000;
      enabled_at  = 0.0;
      forget_shadows();
    endfunction

    function void forget_shadows();
      foreach (shadow_range[host, number]) shadow_range[host][number] = '0;
      foreach (shadow_lat[host]) shadow_lat[host] = 1'b0;
      foreach (shadow_qos[host]) begin
        shadow_qos[host]             = '0;
        shadow_qos[host].token_rate  = 16'd256;
        shadow_qos[host].token_depth = 16'd64;
      end
    endfunction

    // ---- Timing and refresh ----
    task program_timing(input epm_timing_t timing, input epm_refresh_cfg_t refresh);
      apb.write(REG_TIM0, {timing.t_rc, timing.t_ras, timing.t_rp, timing.t_rcd});
      apb.write(REG_TIM1, {timing.t_rtp, timing.t_faw, timing.t_rrd_l, timing.t_rrd_s});
      apb.write(REG_TIM2, {timing.t_wr, timing.t_ccd_l_wr, timing.t_ccd_l, timing.t_ccd_s});
      apb.write(REG_TIM3, {timing.t_rtrs, timing.t_rtw, timing.t_wtr_l, timing.t_wtr_s});
      apb.write(REG_TIM4, {8'h0, timing.t_refsbrd, timing.cwl, timing.cl});
      apb.write(REG_TIM5, {4'h0, timing.t_rfcsb, 4'h0, timing.t_rfc});
      apb.write(REG_PHYLAT, {16'h0, timing.wr_lat, timing.rd_lat});
      apb.write(REG_REFCTL, {6'h0, refresh.enable, refresh.same_bank, 4'h0, refresh.postpone_max,
                             refresh.t_refi});
    endtask

    // The DRAM holds its rows across a controller reset, so every rank is
    // precharged through the firmware queues once the last command of the
    // previous run is safely over.
    task init_dram(input int settle_cycles);
      for (int sc = 0; sc < SUBCHANNELS; sc++) begin
        apb.write(fwq_addr(sc, FWQ_DATA_OFS), {4'h0, 12'(settle_cycles), 16'h0});
        apb.write(fwq_addr(sc, FWQ_PUSH_OFS), 32'(FW_WAIT));
        for (int rank = 0; rank < RANKS; rank++) begin
          apb.write(fwq_addr(sc, FWQ_PUSH_OFS), 32'({rank[0], 1'b0, 3'(FW_PREAB)}));
        end
      end
      for (int sc = 0; sc < SUBCHANNELS; sc++) wait_fwq_idle(sc);
    endtask

    task wait_fwq_idle(input int sc);
      logic [31:0] status;
      int          polls;
      polls = 0;
      do begin
        apb.read(fwq_addr(sc, FWQ_STATUS_OFS), status);
        polls++;
        if (polls > fwq_timeout) $fatal(1, "firmware queue %0d never became idle", sc);
      end while (!status[FWQ_STATUS_IDLE]);
      if (status[FWQ_STATUS_OVERRUN]) epm_log::error($sformatf("firmware queue %0d overflow", sc));
    endtask

    // ---- Ranges and QoS, shadowed ----
    task program_host(input int host, input epm_host_setup setup);
      epm_range_t range;
      epm_qos_host_t qos;
      for (int number = 0; number < RANGES; number++) begin
        range = setup.ranges[number];
        apb.write(range_addr(host, number), {range.valid, 11'h0, range.base});
        apb.write(range_addr(host, number) + epm_apb_addr_t'(RANGE_MAP_OFS),
                  {7'h0, range.extent, 6'h0, range.count});
        shadow_range[host][number] = range;
      end
      qos = setup.qos;
      apb.write(qos_addr(host, QOS_CTRL_OFS), {30'h0, qos.cap_mode, qos.lat_enable});
      apb.write(qos_addr(host, QOS_TOKEN_OFS), {qos.token_depth, qos.token_rate});
      apb.write(qos_addr(host, QOS_LIMIT_OFS), {23'h0, qos.read_limit});
      apb.write(qos_addr(host, QOS_CREDIT_OFS), {18'h0, qos.credits_bw, 2'h0, qos.credits_lat});
      shadow_lat[host] = qos.lat_enable;
      shadow_qos[host] = qos;
    endtask

    // The commit lands between two requests; the testbench changes no
    // ranges of a host with requests in flight.
    task commit();
      model.commit_begin($realtime);
      apb.write(REG_COMMIT, 32'h1);
      foreach (shadow_range[host, number]) model.set_range(host, number, shadow_range[host][number]);
      foreach (shadow_lat[host]) model.set_lat_enable(host, shadow_lat[host]);
      foreach (shadow_qos[host]) begin
        model.set_tokens(host, int'(shadow_qos[host].token_rate),
                         int'(shadow_qos[host].token_depth), shadow_qos[host].cap_mode);
      end
      model.commit_end($realtime);
    endtask

    // Live in the switched build; hosts at or above it are malformed
    task set_host_count(input int count);
      apb.write(REG_HOSTS, 32'(count));
      model.host_count = count;
    endtask

    task enable(input bit on);
      if (on) enabled_at = $realtime;
      apb.write(REG_CTRL, {31'h0, on});
    endtask

    // ---- Extent commands ----
    task extent_command(input epm_extcmd_e op, input int host, input int extent, input bit clear,
                        output epm_extres_e result);
      epm_extcmd_t command;
      epm_extres_e expected;
      logic [31:0] status;
      int          polls;
      command.op     = op;
      command.clear  = clear;
      command.host   = epm_host_t'(host);
      command.extent = epm_extent_id_t'(extent);
      expected       = model.command_start(command, $realtime);
      apb.write(REG_EXT_CMD, {3'h0, clear, 1'b0, 3'(op), 4'h0, epm_host_t'(host), 7'h0,
                              epm_extent_id_t'(extent)});
      polls = 0;
      do begin
        apb.read(REG_EXT_STATUS, status);
        polls++;
        if (polls > ext_timeout) $fatal(1, "extent command %s %0d never finished", op.name(), extent);
      end while (status[EXT_STATUS_BUSY]);
      model.command_end($realtime);
      result = epm_extres_e'(status[7:4]);
      if (result != expected) begin
        epm_log::error($sformatf("extent command %s host %0d extent %0d: result %s, expected %s",
                                 op.name(), host, extent, result.name(), expected.name()));
      end
    endtask

    task extent_state(input int extent, output epm_ext_state_e state, output int owner,
                      output bit dirty);
      logic [31:0] info;
      apb.write(REG_EXT_SEL, 32'(extent));
      apb.read(REG_EXT_INFO, info);
      state = epm_ext_state_e'(info[1:0]);
      owner = int'(info[7:4]);
      dirty = info[8];
    endtask

    // Extent state as the model has it, compared with EXT_INFO
    task check_extent(input int extent);
      epm_ext_state_e state;
      int             owner;
      bit             dirty;
      extent_state(extent, state, owner, dirty);
      if (state != model.ext_state[extent] ||
          (model.ext_owner[extent] >= 0 && owner != model.ext_owner[extent]) ||
          dirty != model.ext_dirty[extent]) begin
        epm_log::error($sformatf(
                       "EXT_INFO of extent %0d: %s owner %0d dirty %0d, model %s owner %0d dirty %0d",
                       extent, state.name(), owner, dirty, model.ext_state[extent].name(),
                       model.ext_owner[extent], model.ext_dirty[extent]));
      end
    endtask

    // ---- Whole setup, as after a core reset ----
    task configure(input epm_pool_setup setup, input bit switched, input int settle_cycles = 1024);
      epm_extres_e result;
      program_timing(setup.timing, setup.refresh);
      if (switched) set_host_count(setup.hosts);
      for (int host = 0; host < setup.hosts; host++) program_host(host, setup.host[host]);
      commit();
      enable(1'b1);
      init_dram(settle_cycles);
      for (int host = 0; host < setup.hosts; host++) begin
        foreach (setup.host[host].extents[index]) begin
          extent_command(EXTCMD_ADD, host, setup.host[host].extents[index], 1'b0, result);
        end
      end
    endtask

    // ---- Error counters ----
    task read_counter(input epm_apb_addr_t addr, output int count);
      logic [31:0] data;
      apb.read(addr, data);
      count = int'(data[ERR_COUNT_W-1:0]);
    endtask
  endclass

endpackage
