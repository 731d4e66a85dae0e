// ============================================================================
// tb_epm_datapath_late.sv  Corrected line behind its early index
// ============================================================================

module tb_epm_datapath_late;

  import epm_pkg::*;
  import epm_secded_ref_pkg::*;
  import epm_tb_util_pkg::watchdog;

  localparam int HALF_PERIOD = 834;
  localparam int FLIP_BEAT = 3;
  localparam int FLIP_BIT = 17;

  // ---- Clock, watchdog and DUT ----
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #HALF_PERIOD clk = ~clk;

  initial watchdog("tb_epm_datapath_late", 64'd2000 * 2 * HALF_PERIOD);

  epm_wb_write_t   wb_write;
  epm_slot_evt_t   wb_read;
  epm_burst_t      wb_burst;
  epm_local_rd_t   local_rd;
  epm_slot_evt_t   fwd_done;
  epm_slot_evt_t   rd_next;
  epm_rd_burst_t   rd_burst;
  epm_slot_evt_t   line_next;
  logic            line_valid;
  epm_dp_line_t    line;
  logic            line_ready;
  epm_err_report_t err_report;

  epm_datapath #(
      .SC(2)
  ) u_datapath (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_wb_write  (wb_write),
      .i_wb_read   (wb_read),
      .o_wb_burst  (wb_burst),
      .i_local_rd  (local_rd),
      .o_fwd_done  (fwd_done),
      .i_rd_next   (rd_next),
      .i_rd_burst  (rd_burst),
      .o_line_next (line_next),
      .o_line_valid(line_valid),
      .o_line      (line),
      .i_line_ready(line_ready),
      .o_err_report(err_report)
  );

  // ---- Tracker lookup model ----
  // Every index taken while the output is free is looked up, and each line
  // must be the entry looked up last.
  bit looked_valid = 1'b0;
  int looked_index;
  int cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (line_valid && (!looked_valid || int'(line.index) != looked_index)) begin
        $fatal(1, "cycle %0d: line for entry %0d, but entry %0d was looked up", cycle, line.index,
               looked_index);
      end
      if (line_next.valid && (!line_valid || line_ready)) begin
        looked_valid = 1'b1;
        looked_index = int'(line_next.index);
      end
    end
  end

  // ---- Stimulus helpers ----
  function automatic epm_line_t make_line(int seed);
    epm_line_t data;
    for (int k = 0; k < LINE_BITS / 32; k++) data[k*32+:32] = 32'(seed * 32'h9e37_79b9 + k * 977);
    return data;
  endfunction

  // The PHY interface names every burst one cycle before it presents it
  function automatic epm_slot_evt_t announce(int index);
    epm_slot_evt_t next;
    next.valid = 1'b1;
    next.index = epm_entry_t'(index);
    return next;
  endfunction

  function automatic epm_rd_burst_t make_burst(int index, epm_line_t data, int flips);
    epm_rd_burst_t burst;
    burst       = '0;
    burst.valid = 1'b1;
    burst.index = epm_entry_t'(index);
    burst.dram  = epm_dram_addr_t'(64'h5a5 + index);
    burst.burst = ref_encode_line(data);
    for (int k = 0; k < flips; k++) burst.burst[FLIP_BEAT][FLIP_BIT+k] ^= 1'b1;
    return burst;
  endfunction

  task automatic expect_line(string step, int index, epm_line_t data, bit corrected, bit poison);
    if (!line_valid || int'(line.index) != index || line.corrected != corrected ||
        line.poison != poison || (!poison && line.data != data)) begin
      $fatal(1, "%s: line valid %b entry %0d corrected %b poison %b, expected entry %0d %b %b%s",
             step, line_valid, line.index, line.corrected, line.poison, index, corrected, poison,
             (!poison && line.data != data) ? ", data differs" : "");
    end
  endtask

  task automatic expect_offer(string step, bit valid, int index);
    if (line_next.valid != valid || (valid && int'(line_next.index) != index)) begin
      $fatal(1, "%s: index offer %b entry %0d, expected %b entry %0d", step, line_next.valid,
             line_next.index, valid, index);
    end
  endtask

  // ---- Case ----
  // A faulty line arrives at cycle 0 and a clean line two cycles later, the
  // closest the PHY interface sends them. With a stall the clean line waits
  // in the read buffer and follows when the output frees.
  task automatic run_case(string name, int first, int second, int flips, bit stall);
    epm_line_t first_data;
    epm_line_t second_data;
    bit        poison;
    first_data  = make_line(first);
    second_data = make_line(second);
    poison      = (flips == 2);

    @(negedge clk);
    rd_next = announce(first);

    // Cycle 0: faulty burst, its index offered at once
    @(negedge clk);
    line_ready = 1'b1;
    rd_next    = '0;
    rd_burst   = make_burst(first, first_data, flips);
    #1;
    expect_offer({name, ", burst cycle"}, 1'b1, first);
    if (line_valid) $fatal(1, "%s: output busy before the case", name);

    // Cycle 1: the line is late, and nothing else may be offered
    @(negedge clk);
    rd_next  = announce(second);
    rd_burst = '0;
    #1;
    if (line_valid) $fatal(1, "%s: line in the cycle after its index, before correction", name);
    expect_offer({name, ", late cycle"}, 1'b0, 0);

    // Cycle 2: corrected line out, next burst arrives
    @(negedge clk);
    rd_next    = '0;
    rd_burst   = make_burst(second, second_data, 0);
    line_ready = !stall;
    #1;
    expect_line({name, ", corrected line"}, first, first_data, !poison, poison);
    expect_offer({name, ", next index"}, 1'b1, second);

    // Cycle 3 on: the clean line follows, at once without a stall
    @(negedge clk);
    rd_burst   = '0;
    line_ready = 1'b1;
    #1;
    if (!stall) begin
      expect_line({name, ", next line"}, second, second_data, 1'b0, 1'b0);
      if (!err_report.valid || err_report.kind != (poison ? ERR_UE : ERR_CE) ||
          int'(err_report.entry) != first || err_report.syndrome != ref_syndrome(
              rd_burst_beat(first_data, flips)
          )) begin
        $fatal(1, "%s: ECC report for the faulty line missing or wrong", name);
      end
    end else begin
      expect_line({name, ", stalled line"}, first, first_data, !poison, poison);
      repeat (6) begin
        @(negedge clk);
        #1;
        if (line_valid) break;
      end
      expect_line({name, ", next line after the stall"}, second, second_data, 1'b0, 1'b0);
    end
    @(negedge clk);
    #1;
    if (line_valid) $fatal(1, "%s: extra line after the case", name);
    repeat (3) @(negedge clk);
    $display("tb_epm_datapath_late: %s passed", name);
  endtask

  function automatic epm_beat_t rd_burst_beat(epm_line_t data, int flips);
    epm_burst_t burst;
    burst = ref_encode_line(data);
    for (int k = 0; k < flips; k++) burst[FLIP_BEAT][FLIP_BIT+k] ^= 1'b1;
    return burst[FLIP_BEAT];
  endfunction

  // ---- Sequence ----
  initial begin
    wb_write   = '0;
    wb_read    = '0;
    local_rd   = '0;
    rd_next    = '0;
    rd_burst   = '0;
    line_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    run_case("corrected line, next line two cycles later", 5, 9, 1, 1'b0);
    run_case("poisoned line, next line two cycles later", 12, 3, 2, 1'b0);
    run_case("corrected line, next line behind a stall", 20, 21, 1, 1'b1);

    $display("TEST PASSED");
    $finish;
  end

endmodule
