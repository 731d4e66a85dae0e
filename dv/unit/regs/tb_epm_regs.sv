// ============================================================================
// tb_epm_regs.sv  Register block test against the register map
// ============================================================================

module tb_epm_regs;
  import epm_pkg::*;
  import epm_reg_pkg::*;
  import epm_tb_util_pkg::*;

  parameter bit SWITCHED = 1'b0;
  localparam int NLANES = SWITCHED ? 2 : 4;
  localparam int HOSTS_USED = SWITCHED ? 16 : 4;
  localparam int HALF_PERIOD = 833;
  localparam longint WATCHDOG_TIME = 64'd200_000 * 2 * HALF_PERIOD;

  // ID, STATUS, TEMP, EXT_STATUS, EXT_INFO, ERR_UE and FIRST_INFO
  localparam logic [15:0] READ_ONLY[7] = '{
      16'h0000,
      16'h0008,
      16'h012C,
      16'h0404,
      16'h040C,
      16'h0514,
      16'h0530
  };

  logic                                      clk;
  logic                                      rst_n;
  logic                                      psel;
  logic                                      penable;
  logic                                      pwrite;
  epm_apb_addr_t                             paddr;
  logic               [           31:0]      pwdata;
  logic               [           31:0]      prdata;
  logic                                      pready;
  logic                                      pslverr;
  logic                                      irq;
  logic                                      enable;
  logic               [    HOST_ID_W:0]      host_count;
  epm_timing_t                               timing;
  epm_refresh_cfg_t                          refresh;
  epm_sched_cfg_t                            sched;
  epm_host_ranges_t   [  MAX_HOSTS-1:0]      ranges;
  epm_qos_host_t      [  MAX_HOSTS-1:0]      qos_host;
  epm_qos_global_t                           qos_global;
  epm_scrub_cfg_t                            scrub;
  logic               [            1:0]      temp_in;
  logic               [            1:0]      temp_out;
  logic                                      ext_cmd_valid;
  epm_extcmd_t                               ext_cmd;
  epm_extcmd_status_t                        ext_status;
  logic                                      ext_done;
  epm_extent_t        [    EXTENTS-1:0]      extents;
  logic               [CLEAR_SLOTS-1:0]      clear_active;
  logic               [SUBCHANNELS-1:0]      fw_push;
  epm_fw_cmd_t                               fw_cmd;
  logic               [SUBCHANNELS-1:0][4:0] fw_count;
  logic               [SUBCHANNELS-1:0]      fw_idle;
  logic               [ERR_CLEAR_W-1:0]      count_clear;
  epm_err_counts_t                           counts;
  epm_err_report_t                           first;
  logic               [      IRQ_W-1:0]      irq_events;
  epm_lat_sample_t    [     NLANES-1:0]      lat;
  logic               [     NLANES-1:0]      lane_ready;

  int                                        ext_pulses = 0;
  int                                        cycle = 0;
  epm_rng                                    rng = new(32'd4711);

  epm_regs #(
      .NLANES  (NLANES),
      .SWITCHED(SWITCHED)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .o_enable       (enable),
      .o_host_count   (host_count),
      .o_timing       (timing),
      .o_refresh      (refresh),
      .o_sched        (sched),
      .o_ranges       (ranges),
      .o_qos_host     (qos_host),
      .o_qos_global   (qos_global),
      .o_scrub        (scrub),
      .i_temp_hot     (temp_in),
      .o_temp_hot     (temp_out),
      .o_ext_cmd_valid(ext_cmd_valid),
      .o_ext_cmd      (ext_cmd),
      .i_ext_status   (ext_status),
      .i_ext_done     (ext_done),
      .i_extents      (extents),
      .i_clear_active (clear_active),
      .o_fw_push      (fw_push),
      .o_fw_cmd       (fw_cmd),
      .i_fw_count     (fw_count),
      .i_fw_idle      (fw_idle),
      .o_count_clear  (count_clear),
      .i_counts       (counts),
      .i_first        (first),
      .i_irq_events   (irq_events),
      .i_lat          (lat),
      .i_lane_ready   (lane_ready)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) if (ext_cmd_valid) ext_pulses++;

  int clear_pulses = 0;
  always @(posedge clk) if (count_clear == '1) clear_pulses++;

  always @(posedge clk) cycle++;

  // ---- Histogram stream ----
  // Drives one sample a cycle on lane 0 to bin 2 or 3 of one host, two bins
  // of one RAM line, and records the edge at which each is taken. Samples are
  // driven 2 time units after the edge, when the clear's edge is known.
  localparam int HIST_SHIFT = 2;
  localparam int STREAM_HOST = SWITCHED ? 3 : 0;
  localparam int MAX_EDGE = 32'h7FFF_FFFF;

  bit stream_on = 1'b0;
  bit stream_split = 1'b0;
  int stream_clear_edge = MAX_EDGE;
  int stream_bin[$];
  int stream_edge[$];

  task automatic run_stream();
    int bin;
    while (stream_on) begin
      @(posedge clk);
      #2;
      if (stream_split) begin
        bin = (cycle + 1 > stream_clear_edge) ? 2 : 3;
      end else begin
        bin = 2 + int'(rng.below(2));
      end
      lat[0] = '{valid: 1'b1, host: 4'(STREAM_HOST), cycles: 16'(bin << HIST_SHIFT)};
      stream_bin.push_back(bin);
      stream_edge.push_back(cycle + 1);
    end
    @(posedge clk);
    #2;
    lat[0] = '0;
  endtask

  // Clears the histograms under the stream and checks every bin of the host.
  // Each of bins 2 and 3 must hold at least its samples taken after the walk
  // and at most those taken after the clear's edge. The other bins hold zero.
  task automatic hist_clear_under_stream(input bit split);
    int          walk;
    int          clear_edge;
    int          lower      [16];
    int          upper      [16];
    logic [31:0] data;
    logic [15:0] host_base;

    walk      = SWITCHED ? 128 : 8;
    host_base = 16'h4000 + 16'(16'h40 * STREAM_HOST);
    stream_bin.delete();
    stream_edge.delete();
    stream_split      = split;
    stream_clear_edge = MAX_EDGE;
    stream_on         = 1'b1;
    fork
      run_stream();
    join_none

    // Pre-clear counts, and two reads of the lane under the stream
    repeat (150) @(posedge clk);
    rd(host_base, data);
    rd(host_base + 16'd4, data);
    wr(16'h0704, 32'h1);
    #1;
    clear_edge        = cycle;
    stream_clear_edge = clear_edge;
    repeat (walk + 150) @(posedge clk);
    stream_on = 1'b0;
    repeat (12) @(posedge clk);

    foreach (lower[b]) begin
      lower[b] = 0;
      upper[b] = 0;
    end
    foreach (stream_bin[i]) begin
      if (stream_edge[i] > clear_edge) begin
        upper[stream_bin[i]]++;
      end
      if (stream_edge[i] > clear_edge + walk) begin
        lower[stream_bin[i]]++;
      end
    end
    check(upper[2] > 0 && lower[2] > 0, "histogram stream sent no bin 2 sample after the clear");
    if (!split) begin
      check(lower[3] > 0, "histogram stream sent no bin 3 sample after the clear");
    end

    for (int b = 0; b < 16; b++) begin
      rd(host_base + 16'(4 * b), data);
      check(int'(data) >= lower[b] && int'(data) <= upper[b], $sformatf(
            "histogram bin %0d after a clear under traffic (split %0d) read %0d, expected %0d to %0d",
            b,
            split,
            data,
            lower[b],
            upper[b]
            ));
    end
  endtask

  // ---- Histogram reads under a full stream ----
  // Lane 0 sends a sample every cycle to a random bin while software reads
  // the bins back to back. Every read must hold each sample taken at least
  // six edges before its access phase ends and none taken after, and at the
  // end every bin must hold exactly its samples.
  localparam int DENSE_CYCLES = 3000;
  localparam int READ_LAG = 6;

  bit dense_on = 1'b0;
  int dense_bin[$];
  int dense_edge[$];

  task automatic run_dense();
    int bin;
    while (dense_on) begin
      @(posedge clk);
      #2;
      bin = int'(rng.below(16));
      lat[0] = '{
          valid: 1'b1,
          host: 4'(STREAM_HOST),
          cycles: 16'((bin << HIST_SHIFT) + int'(rng.below(1 << HIST_SHIFT)))
      };
      dense_bin.push_back(bin);
      dense_edge.push_back(cycle + 1);
    end
    @(posedge clk);
    #2;
    lat[0] = '0;
  endtask

  // APB read that also returns the edge ending the first access cycle
  task automatic rd_timed(input logic [15:0] addr, output logic [31:0] data, output int edge_end);
    int waits;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= addr;
    @(posedge clk);
    penable <= 1'b1;
    #1;
    edge_end = cycle + 1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 4) $fatal(1, "tb_epm_regs: PREADY missing at %h", addr);
    end while (!pready);
    data = prdata;
    check(!pslverr, $sformatf("histogram read %h PSLVERR", addr));
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  function automatic int dense_count(input int bin, input int last_edge);
    int count;
    count = 0;
    foreach (dense_bin[i]) begin
      if (dense_bin[i] == bin && dense_edge[i] <= last_edge) count++;
    end
    return count;
  endfunction

  task automatic hist_reads_under_stream();
    int          walk;
    int          edge_end;
    int          reads;
    int          started;
    int          bin;
    int          low;
    int          high;
    logic [31:0] data;
    logic [15:0] host_base;

    walk      = SWITCHED ? 128 : 8;
    host_base = 16'h4000 + 16'(16'h40 * STREAM_HOST);
    wr(16'h0704, 32'h1);
    repeat (walk + 4) @(posedge clk);
    dense_bin.delete();
    dense_edge.delete();
    dense_on = 1'b1;
    fork
      run_dense();
    join_none

    // Back-to-back reads of random bins while the stream runs
    #1;
    started = cycle;
    reads   = 0;
    while (cycle < started + DENSE_CYCLES) begin
      bin = int'(rng.below(16));
      rd_timed(host_base + 16'(4 * bin), data, edge_end);
      low  = dense_count(bin, edge_end - READ_LAG);
      high = dense_count(bin, edge_end);
      check(int'(data) >= low && int'(data) <= high, $sformatf(
            "histogram bin %0d read under a full stream returned %0d, expected %0d to %0d",
            bin,
            data,
            low,
            high
            ));
      reads++;
    end
    dense_on = 1'b0;
    repeat (12) @(posedge clk);
    check(reads > DENSE_CYCLES / 5, "too few histogram reads under the full stream");
    check(dense_bin.size() >= DENSE_CYCLES, "full stream sent too few samples");

    // Every sample counted
    for (int b = 0; b < 16; b++) begin
      rd(host_base + 16'(4 * b), data);
      check(int'(data) == dense_count(b, MAX_EDGE), $sformatf(
            "histogram bin %0d after %0d reads under a full stream read %0d, expected %0d",
            b,
            reads,
            data,
            dense_count(
                b, MAX_EDGE
            )
            ));
    end
    $display("tb_epm_regs: %0d samples, one a cycle, counted under %0d histogram reads",
             dense_bin.size(), reads);
  endtask

  // ---- Watchdog ----
  initial watchdog("tb_epm_regs", WATCHDOG_TIME);

  // ---- APB tasks ----
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    int waits;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 4) $fatal(1, "tb_epm_regs: PREADY missing at %h", addr);
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, unused, err);
    check(err == expect_err, $sformatf("write %h PSLVERR %0d, expected %0d", addr, err, expect_err
          ));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    logic err;
    apb(1'b0, addr, 32'h0, data, err);
    check(err == expect_err, $sformatf("read %h PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic expect_rd(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === value, $sformatf("%s at %h read %h, expected %h", what, addr, data, value));
  endtask

  // ---- Reset values from the register map ----
  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    string       name;
  } reset_row_t;

  reset_row_t reset_rows[$];

  function automatic void add(input logic [15:0] addr, input logic [31:0] value, input string name);
    reset_rows.push_back('{addr, value, name});
  endfunction

  // ---- Field masks from the register map ----
  reset_row_t field_rows[$];

  function automatic void mask(input logic [15:0] addr, input logic [31:0] value,
                               input string name);
    field_rows.push_back('{addr, value, name});
  endfunction

  initial begin
    mask(16'h0004, 32'h0000_0001, "CTRL");
    mask(16'h0010, SWITCHED ? 32'h0000_001F : 32'd4, "HOSTS");
    mask(16'h0100, 32'hFFFF_FFFF, "TIM0");
    mask(16'h0104, 32'hFFFF_FFFF, "TIM1");
    mask(16'h0108, 32'hFFFF_FFFF, "TIM2");
    mask(16'h010C, 32'hFFFF_FFFF, "TIM3");
    mask(16'h0110, 32'h00FF_FFFF, "TIM4");
    mask(16'h0114, 32'h0FFF_0FFF, "TIM5");
    mask(16'h0118, 32'h0000_FFFF, "PHYLAT");
    mask(16'h011C, 32'h030F_FFFF, "REFCTL");
    mask(16'h0120, 32'h0000_3F3F, "SCHED0");
    mask(16'h0124, 32'h0FFF_0FFF, "SCHED1");
    mask(16'h0128, 32'h0001_FFFF, "PAGE");
    mask(16'h0300, 32'h0000_1F1F, "QOS_RSV");
    mask(16'h0304, 32'h0000_FFFF, "CLEAR_RATE");
    mask(16'h0308, 32'h0000_FFFF, "SCRUB_RATE");
    mask(16'h0408, 32'h0000_01FF, "EXT_SEL");
    mask(16'h0500, 32'hFFFF_FF01, "SCRUB_CTRL");
    mask(16'h0544, 32'h0000_007F, "INT_MASK");
    mask(16'h0700, 32'h0000_000F, "HIST_CTRL");
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      mask(16'h0600 + 16'(16 * sc), 32'h0FFF_FFFF, $sformatf("FWQ_DATA %0d", sc));
    end
    for (int host = 0; host < HOSTS_USED; host += HOSTS_USED - 1) begin
      automatic logic [15:0] range = 16'h1038 + 16'(16'h40 * host);
      automatic logic [15:0] qos = 16'h2000 + 16'(16'h20 * host);
      mask(range, 32'h800F_FFFF, $sformatf("RANGE_BASE %0d 7", host));
      mask(range + 16'h4, 32'h01FF_03FF, $sformatf("RANGE_MAP %0d 7", host));
      mask(qos, 32'h0000_0003, $sformatf("QOS_CTRL %0d", host));
      mask(qos + 16'h4, 32'hFFFF_FFFF, $sformatf("QOS_TOKEN %0d", host));
      mask(qos + 16'h8, 32'h0000_01FF, $sformatf("QOS_LIMIT %0d", host));
      mask(qos + 16'hC, 32'h0000_3F3F, $sformatf("QOS_CREDIT %0d", host));
    end
  end

  initial begin
    logic [31:0] data;
    logic [31:0] expected;

    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    temp_in = 2'b00;
    ext_status = '0;
    ext_done = 0;
    extents = '0;
    for (int e = 0; e < EXTENTS; e++) begin
      extents[e].dirty = 1'b1;
    end
    clear_active = '0;
    fw_count = '0;
    fw_idle = '1;
    counts = '0;
    first = '0;
    irq_events = '0;
    lat = '0;
    lane_ready = '1;
    rst_n = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    // Histogram RAMs are cleared by a walk after reset
    repeat (300) @(posedge clk);

    add(16'h0000, 32'h4550_4D01, "ID");
    add(16'h0004, 32'h0000_0000, "CTRL");
    add(16'h0010, SWITCHED ? 32'd16 : 32'd4, "HOSTS");
    add(16'h0100, {8'd116, 8'd77, 8'd39, 8'd39}, "TIM0");
    add(16'h0104, {8'd18, 8'd32, 8'd12, 8'd8}, "TIM1");
    add(16'h0108, {8'd72, 8'd48, 8'd12, 8'd8}, "TIM2");
    add(16'h010C, {8'd2, 8'd14, 8'd24, 8'd6}, "TIM3");
    add(16'h0110, {8'd0, 8'd72, 8'd38, 8'd40}, "TIM4");
    add(16'h0114, {4'd0, 12'd312, 4'd0, 12'd708}, "TIM5");
    add(16'h0118, {16'd0, 8'd38, 8'd40}, "PHYLAT");
    add(16'h011C, {6'd0, 1'b1, 1'b1, 4'd0, 4'd4, 16'd4680}, "REFCTL");
    add(16'h0120, {18'd0, 6'd8, 2'd0, 6'd24}, "SCHED0");
    add(16'h0124, {4'd0, 12'd1024, 4'd0, 12'd256}, "SCHED1");
    add(16'h0128, {15'd0, 1'b1, 8'd64, 8'd8}, "PAGE");
    add(16'h0300, {19'd0, 5'd2, 3'd0, 5'd4}, "QOS_RSV");
    add(16'h0304, 32'd16, "CLEAR_RATE");
    add(16'h0308, 32'd0, "SCRUB_RATE");
    add(16'h040C, 32'h0000_0100, "EXT_INFO");
    add(16'h0500, {24'd65536, 8'd0}, "SCRUB_CTRL");
    add(16'h0540, 32'd0, "INT_STATUS");
    add(16'h0544, 32'd0, "INT_MASK");
    add(16'h0700, 32'd3, "HIST_CTRL");
    add(16'h0608, 32'h0000_0100, "FWQ_STATUS 0");
    add(16'h2000, 32'd0, "QOS_CTRL 0");
    add(16'h2004, {16'd64, 16'd256}, "QOS_TOKEN 0");
    add(16'h2008, SWITCHED ? 32'd16 : 32'd128, "QOS_LIMIT 0");
    add(16'h200C, SWITCHED ? {18'd0, 6'd3, 2'd0, 6'd1} : {18'd0, 6'd24, 2'd0, 6'd8},
        "QOS_CREDIT 0");
    add(16'h1000, 32'd0, "RANGE_BASE 0 0");

    // ---- Reset values ----
    foreach (reset_rows[i]) begin
      expect_rd(reset_rows[i].addr, reset_rows[i].value, {"reset ", reset_rows[i].name});
    end
    check(timing.t_rcd == 8'd39 && timing.t_rfc == 12'd708 && timing.t_ccd_l_wr == 8'd48,
          "timing outputs differ from the reset values");
    check(refresh.same_bank && refresh.enable && refresh.t_refi == 16'd4680,
          "refresh outputs differ from the reset values");

    // ---- Read and write back ----
    for (int round = 0; round < 20; round++) begin
      logic [31:0] value;
      value = rng.next();
      wr(16'h0100, value);
      expect_rd(16'h0100, value, "TIM0");
      check(timing.t_rcd == value[7:0] && timing.t_rc == value[31:24], "TIM0 output");
      wr(16'h0114, value);
      expect_rd(16'h0114, value & 32'h0FFF_0FFF, "TIM5");
      wr(16'h011C, value);
      expect_rd(16'h011C, value & 32'h030F_FFFF, "REFCTL");
      wr(16'h0124, value);
      expect_rd(16'h0124, value & 32'h0FFF_0FFF, "SCHED1");
      wr(16'h0500, value);
      expect_rd(16'h0500, value & 32'hFFFF_FF01, "SCRUB_CTRL");
      check(scrub.interval == value[31:8], "SCRUB_CTRL output");
    end

    // ---- Unmapped addresses ----
    rd(16'h0002, data, 1'b1);
    rd(16'h0014, data, 1'b1);
    rd(16'h0130, data, 1'b1);
    rd(16'h0800, data, 1'b1);
    rd(16'h060C, data, 1'b1);
    rd(16'h2010, data, 1'b1);
    wr(16'h3000, 32'h1, 1'b1);
    if (!SWITCHED) begin
      rd(16'h1100, data, 1'b1);
      rd(16'h2080, data, 1'b1);
      rd(16'h4000 + 16'h400 * NLANES, data, 1'b1);
    end else begin
      rd(16'h4000 + 16'h400 * NLANES, data, 1'b1);
    end

    rd(16'h0410, data, 1'b1);
    wr(16'h0410, 32'h1, 1'b1);

    // ---- Writes to read-only registers ----
    // Listed registers answer without PSLVERR and keep their value
    foreach (READ_ONLY[i]) begin
      rd(READ_ONLY[i], expected);
      wr(READ_ONLY[i], ~expected);
      expect_rd(READ_ONLY[i], expected, "read-only register after a write");
    end
    rd(16'h400C, expected);
    wr(16'h400C, ~expected);
    expect_rd(16'h400C, expected, "histogram bin after a write");
    expect_rd(16'h0004, 32'h0, "CTRL after writes to read-only registers");

    // ---- Shadow and commit ----
    wr(16'h1000 + 16'h40 * 2 + 8 * 3, 32'h8001_2345);
    wr(16'h1004 + 16'h40 * 2 + 8 * 3, 32'h0123_0010);
    wr(16'h2000 + 16'h20 * 1, 32'h3);
    expect_rd(16'h1000 + 16'h40 * 2 + 8 * 3, 32'h8001_2345, "range shadow base");
    expect_rd(16'h1004 + 16'h40 * 2 + 8 * 3, 32'h0123_0010, "range shadow map");
    check(!ranges[2][3].valid && ranges[2][3].base == 0, "range live before commit");
    check(!qos_host[1].lat_enable, "qos live before commit");
    wr(16'h000C, 32'h1);
    @(posedge clk);
    check(ranges[2][3].valid && ranges[2][3].base == 20'h12345, "range live base after commit");
    check(ranges[2][3].count == 10'h10 && ranges[2][3].extent == 9'h123,
          "range live map after commit");
    check(qos_host[1].lat_enable && qos_host[1].cap_mode, "qos live after commit");

    // ---- Interrupts ----
    wr(16'h0544, 32'h7F);
    @(posedge clk);
    irq_events <= 7'b000_0010;
    @(posedge clk);
    irq_events <= '0;
    ext_done   <= 1'b1;
    @(posedge clk);
    ext_done <= 1'b0;
    repeat (2) @(posedge clk);
    check(irq, "IRQ not raised");
    expect_rd(16'h0540, 32'h22, "INT_STATUS after events");
    wr(16'h0540, 32'h02);
    expect_rd(16'h0540, 32'h20, "INT_STATUS after W1C");
    wr(16'h0540, 32'h20);
    repeat (2) @(posedge clk);
    check(!irq, "IRQ still raised");

    // ---- Error log ----
    counts <= '{
        ce: 16'h1234,
        ue: 16'h0002,
        access : 16'h0003,
        malformed: 16'h0004,
        scrub_ce: 16'h0105,
        scrub_ue: 16'hFFFF
    };
    first.valid <= 1'b1;
    first.kind <= ERR_UE;
    first.scrub <= 1'b1;
    first.sc <= 2'd2;
    first.dram <= '{rank: 1'b1, bg: 3'd5, bank: 2'd3, row: 17'h1ABCD, col: 6'h2A};
    first.syndrome <= 8'hC3;
    first.entry <= 5'h15;
    first.host <= 4'd9;
    first.haddr <= 42'h2AB_CDEF_0123;
    @(posedge clk);
    expect_rd(16'h0510, 32'h1234, "ERR_CE");
    expect_rd(16'h0514, 32'h0002, "ERR_UE");
    expect_rd(16'h0518, 32'h0003, "ERR_ACCESS");
    expect_rd(16'h051C, 32'h0004, "ERR_MALFORM");
    expect_rd(16'h0524, 32'hFFFF_0105, "ERR_SCRUB");
    expect_rd(16'h0530, {
              8'hC3, 4'd0, 4'd9, 2'd0, 2'd3, 1'b0, 3'd5, 1'b0, 1'b1, 2'd2, 1'b1, 2'd1, 1'b1},
              "FIRST_INFO");
    expect_rd(16'h0534, {2'd0, 6'h2A, 2'd0, 5'h00, 17'h1ABCD}, "FIRST_RC");
    expect_rd(16'h0538, 32'hCDEF_0123, "FIRST_HA_LO");
    expect_rd(16'h053C, 32'h0000_02AB, "FIRST_HA_HI");
    wr(16'h0520, 32'hFFFF_FFFF);
    repeat (2) @(posedge clk);
    check(clear_pulses == 1, "ERR_CLEAR did not pulse every clear bit once");
    expect_rd(16'h0520, 32'h0, "ERR_CLEAR reads zero");

    // ---- Extent command ----
    wr(16'h0400, {3'd0, 1'b1, 1'b0, 3'd1, 4'd0, 4'd5, 7'd0, 9'd300});
    repeat (2) @(posedge clk);
    check(ext_pulses == 1, "EXT_CMD produced no pulse");
    check(
        ext_cmd.op == EXTCMD_ADD && ext_cmd.host == 4'd5 && ext_cmd.extent == 9'd300 &&
          ext_cmd.clear,
        "EXT_CMD fields");
    ext_status <= '{busy: 1'b1, result: EXTRES_PENDING};
    wr(16'h0400, {5'd0, 3'd2, 4'd0, 4'd5, 7'd0, 9'd300});
    repeat (2) @(posedge clk);
    check(ext_pulses == 1, "EXT_CMD accepted while busy");
    expect_rd(16'h0404, 32'hF1, "EXT_STATUS busy");
    ext_status <= '{busy: 1'b0, result: EXTRES_OK};
    extents[7] <= '{state: EXT_CLEARING, owner: 4'd9, dirty: 1'b0};
    wr(16'h0408, 32'd7);
    expect_rd(16'h040C, 32'h93, "EXT_INFO of extent 7");

    // ---- Firmware queue ----
    wr(16'h0610, {4'd0, 12'd100, 8'hA5, 8'h0D});
    wr(16'h0614, {27'd0, 1'b1, 1'b0, 3'd0});
    @(posedge clk);
    check(
        fw_cmd.op == FW_MRW && fw_cmd.rank && fw_cmd.mr_addr == 8'h0D &&
          fw_cmd.mr_data == 8'hA5 && fw_cmd.wait_cycles == 12'd100,
        "FWQ command fields");
    fw_count[2] <= 5'd16;
    wr(16'h0624, 32'h2);
    expect_rd(16'h0628, 32'h0000_0310, "FWQ_STATUS overflow");
    wr(16'h0628, 32'h200);
    expect_rd(16'h0628, 32'h0000_0110, "FWQ_STATUS after overflow clear");

    // ---- Histograms ----
    wr(16'h0700, 32'd2);
    for (int sample = 0; sample < 40; sample ++) begin
      @(posedge clk);
      lat[0] <= '{valid: 1'b1, host: SWITCHED ? 4'd3 : 4'd0, cycles: 16'(sample)};
    end
    @(posedge clk);
    lat[0] <= '0;
    repeat (10) @(posedge clk);
    for (int bin = 0; bin < 16; bin++) begin
      expected = (bin < 10) ? 32'd4 : 32'd0;
      expect_rd(16'h4000 + (SWITCHED ? 16'h40 * 3 : 16'h0) + 16'(4 * bin), expected, $sformatf(
                "histogram bin %0d", bin));
    end

    // ---- Histogram clear under traffic ----
    wr(16'h0700, 32'(HIST_SHIFT));
    hist_clear_under_stream(1'b0);
    hist_clear_under_stream(1'b1);
    hist_reads_under_stream();

    // ---- Bits not in the map ----
    // Every writable register takes all ones and must read back only the
    // fields of its table
    foreach (field_rows[i]) begin
      wr(field_rows[i].addr, 32'hFFFF_FFFF);
      expect_rd(field_rows[i].addr, field_rows[i].value, {"all ones in ", field_rows[i].name});
    end
    for (int sc = 0; sc < SUBCHANNELS; sc++) begin
      wr(16'h0600 + 16'(16 * sc), 32'hF000_0000);
      expect_rd(16'h0600 + 16'(16 * sc), 32'h0, $sformatf("bits 31:28 of FWQ_DATA %0d", sc));
    end
    wr(16'h0540, 32'hFFFF_FFFF);
    expect_rd(16'h0540, 32'h0, "INT_STATUS after all ones");

    // ---- Temperature ----
    temp_in <= 2'b10;
    repeat (4) @(posedge clk);
    expect_rd(16'h012C, 32'h2, "TEMP");

    finish_test();
  end

endmodule
