// ============================================================================
// tb_pool_model.sv  Directed checks of the pool reference model
// ============================================================================



module tb_pool_model;

  import epm_pkg::*;
  import epm_tb_pkg::*;
  import epm_pool_model_pkg::*;

  epm_pool_model model;
  int            checks;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void expect_true(input bit condition, input string what);
    checks++;
    if (!condition) epm_log::error(what);
  endfunction

  function automatic epm_line_t fill(input int value);
    return {16{32'(value)}};
  endfunction

  // Legal set compared as a sorted list of fill values
  function automatic void expect_legal(input epm_dline_t dline, input realtime sent,
                                       input realtime answered, input int stream,
                                       input int expected[$], input string what);
    epm_line_t values[$];
    int        seen[$];
    model.legal_values(dline, sent, answered, stream, values);
    foreach (values[index]) seen.push_back(int'(values[index][31:0]));
    seen.sort();
    expected.sort();
    checks++;
    if (seen != expected) begin
      epm_log::error($sformatf("%s: legal %p, expected %p", what, seen, expected));
    end
  endfunction

  function automatic epm_extcmd_t command(input epm_extcmd_e op, input int host,
                                          input int extent, input bit clear);
    epm_extcmd_t value;
    value.op     = op;
    value.clear  = clear;
    value.host   = epm_host_t'(host);
    value.extent = epm_extent_id_t'(extent);
    return value;
  endfunction

  function automatic epm_range_t range_of(input int base, input int count, input int extent);
    epm_range_t value;
    value.valid  = 1'b1;
    value.base   = HOST_EXT_W'(base);
    value.count  = EXT_COUNT_W'(count);
    value.extent = epm_extent_id_t'(extent);
    return value;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_address_map();
    epm_dram_addr_t dram;
    epm_dline_t     dline;
    epm_haddr_t     addr;

    // Host byte address 0x12_3456_7FC0: unit 0x123, region 0x456, line 0x1FF
    addr = 42'h12_3456_7FC0 >> 6;
    expect_true(haddr_unit(addr) == 20'h123, "host address unit");
    dline = dline_make(9'h1A5, addr);
    expect_true(dline == {9'h1A5, 22'h1159FF}, "device line address");
    expect_true(dline_region(dline) == 12'h456, "clear region");
    expect_true(dline_extent(dline) == 9'h1A5, "extent field");

    // Device byte address bits, from the line address shifted by 6
    // D = 0x1A5_4567FC0: sc D[9:8]=3, col {D[16:13],D[7:6]} = {0011,11},
    // bank D[18:17]^D[21:20] = 11^01, bg D[12:10]^D[24:22] = 111^001,
    // rank D[19] = 0, row D[36:20] = 0x1A545
    dram = dline_dram(dline);
    expect_true(dline_sc(dline) == 2'd3, "subchannel");
    expect_true(dram.col == 6'h0F, "column");
    expect_true(dram.bank == 2'd2, "bank hash");
    expect_true(dram.bg == 3'd6, "bank group hash");
    expect_true(dram.rank == 1'b0, "rank");
    expect_true(dram.row == 17'h1A545, "row");

    // Inverse of the map over random lines
    for (int trial = 0; trial < 1000; trial++) begin
      dline = DLINE_W'({$urandom(), $urandom()});
      expect_true(dram_dline(int'(dline_sc(dline)), dline_dram(dline)) == dline,
                  $sformatf("inverse of the address map at line 0x%08h", dline));
    end
  endtask

  task automatic check_decode();
    epm_decode_t result;
    model.core_reset(0.0);
    model.set_range(0, 0, range_of('h100, 2, 7));
    model.set_range(0, 1, range_of('h100, 1, 300));
    model.set_range(0, 2, range_of('h200, 4, 510));
    model.set_lat_enable(0, 1'b0);

    result = model.decode(0, OPC_READ, CLASS_BW, haddr_make('h101, 3, 5));
    expect_true(result.hit && result.range == 0 && result.extent == 8 && !result.past_end,
                "lowest range wins and offsets the extent");
    result = model.decode(0, OPC_READ, CLASS_BW, haddr_make('h102, 0, 0));
    expect_true(!result.hit, "address past the range count misses");
    result = model.decode(0, OPC_READ, CLASS_BW, haddr_make('h201, 0, 0));
    expect_true(result.hit && !result.past_end && result.extent == 511, "last extent");
    result = model.decode(0, OPC_READ, CLASS_BW, haddr_make('h202, 0, 0));
    expect_true(result.hit && result.past_end, "extent index past 511");
    result = model.decode(0, 3'd0, CLASS_BW, haddr_make('h100, 0, 0));
    expect_true(result.malformed, "undefined opcode");
    result = model.decode(0, OPC_WRITE, CLASS_LAT, haddr_make('h100, 0, 0));
    expect_true(result.malformed, "latency class without LAT_ENABLE");
    result = model.decode(1, OPC_WRITE, CLASS_BW, haddr_make('h100, 0, 0));
    expect_true(!result.hit, "ranges are per host");
  endtask

  task automatic check_commands();
    bit ok;
    bit refused;
    model.core_reset(0.0);
    expect_true(model.command_start(command(EXTCMD_RELEASE, 0, 4, 0), 10.0) == EXTRES_INVALID,
                "release of a free extent");
    model.command_end(11.0);
    for (int extent = 0; extent < CLEAR_SLOTS; extent++) begin
      expect_true(model.command_start(command(EXTCMD_ADD, 1, extent, 0), 20.0) == EXTRES_OK,
                  "add");
      model.command_end(30.0);
    end
    expect_true(model.ext_state[2] == EXT_CLEARING, "a dirty extent is cleared on add");
    expect_true(model.command_start(command(EXTCMD_ADD, 1, 9, 0), 40.0) == EXTRES_BUSY,
                "fifth clear slot");
    model.command_end(41.0);
    expect_true(model.ext_state[9] == EXT_FREE, "busy add changes nothing");
    expect_true(model.command_start(command(EXTCMD_ADD, 1, 2, 0), 42.0) == EXTRES_INVALID,
                "add of an owned extent");
    model.command_end(43.0);
    expect_true(model.command_start(command(EXTCMD_RELEASE, 2, 2, 0), 44.0) == EXTRES_INVALID,
                "release by a host that is not the owner");
    model.command_end(45.0);
    expect_true(model.command_start(command(EXTCMD_REASSIGN, 3, 2, 0), 46.0) == EXTRES_OK,
                "reassign of a clearing extent reuses its slot");
    model.command_end(47.0);
    expect_true(model.ext_owner[2] == 3, "reassign moves the owner");
    expect_true(model.command_start(epm_extcmd_t'('0), 48.0) == EXTRES_INVALID, "undefined op");
    model.command_end(49.0);

    // Access windows around the release of extent 1 by host 1 at 100..150
    expect_true(model.command_start(command(EXTCMD_RELEASE, 1, 1, 0), 100.0) == EXTRES_OK,
                "release");
    model.command_end(150.0);
    model.access_window(1, 1, 60.0, 90.0, ok, refused);
    expect_true(ok && !refused, "owner before the release");
    model.access_window(1, 1, 60.0, 120.0, ok, refused);
    expect_true(ok && refused, "request spanning the release");
    model.access_window(1, 1, 151.0, 160.0, ok, refused);
    expect_true(!ok && refused, "old owner after the release");
    model.access_window(1, 2, 60.0, 90.0, ok, refused);
    expect_true(!ok && refused, "another host");
    expect_true(model.ext_dirty[1] && model.ext_state[1] == EXT_FREE, "released extent is dirty");
  endtask

  task automatic check_ordering();
    epm_write_rec first;
    epm_write_rec second;
    epm_write_rec third;
    epm_dline_t   line;
    int           bw;
    int           lat;
    epm_line_t    value;

    model.core_reset(0.0);
    void'(model.command_start(command(EXTCMD_ADD, 0, 5, 0), 10.0));
    model.command_end(20.0);
    line = dline_make(9'd5, haddr_make(0, 0, 1));
    bw   = stream_of(0, 0, CLASS_BW);
    lat  = stream_of(0, 0, CLASS_LAT);

    expect_legal(line, 30.0, 40.0, bw, '{0}, "new extent reads zero");
    expect_legal(line, 15.0, 40.0, bw, '{0}, "read sent while the add runs");

    // Write 1 sent 100, completed 120
    first = model.write_sent(line, fill(1), 100.0, bw, 1'b0);
    expect_legal(line, 90.0, 110.0, lat, '{0, 1}, "read concurrent with a write");
    expect_legal(line, 101.0, 140.0, bw, '{1}, "same stream orders the read after the write");
    expect_legal(line, 101.0, 140.0, lat, '{0, 1}, "other class is not ordered");
    expect_legal(line, 90.0, 130.0, bw, '{0}, "read sent before the write on the same stream");
    model.write_done(line, first, 120.0);
    expect_legal(line, 121.0, 140.0, lat, '{1}, "read after the completion");
    expect_legal(line, 110.0, 140.0, lat, '{0, 1}, "read sent before the completion");

    // Write 2 sent 200 on the latency class, write 3 sent 210 on bandwidth
    second = model.write_sent(line, fill(2), 200.0, lat, 1'b0);
    third  = model.write_sent(line, fill(3), 210.0, bw, 1'b0);
    expect_legal(line, 205.0, 260.0, lat, '{2, 3}, "write 1 hidden by write 2 on the stream");
    expect_legal(line, 190.0, 260.0, STREAM_NONE, '{1, 2, 3}, "two writes in flight");
    model.write_done(line, third, 230.0);
    model.write_done(line, second, 240.0);
    expect_legal(line, 235.0, 260.0, bw, '{2, 3}, "admission order of two streams is free");
    expect_legal(line, 245.0, 260.0, bw, '{2, 3}, "both completed, order still free");
    expect_true(!model.settled_value(line, 300.0, value), "final value is not decided");

    // Write 4 sent after both completed hides them
    first = model.write_sent(line, fill(4), 300.0, lat, 1'b0);
    model.write_done(line, first, 320.0);
    expect_legal(line, 330.0, 340.0, bw, '{4}, "newest completed write");
    expect_true(model.settled_value(line, 400.0, value) && value == fill(4), "settled value");
    model.prune(line, 400.0);
    expect_true(model.lines[line].writes.size() == 1, "older writes are pruned");

    // Abandoned write: optional until the port is ready again at 600
    second = model.write_sent(line, fill(5), 500.0, bw, 1'b0);
    model.write_abandon(second);
    expect_legal(line, 550.0, 560.0, lat, '{4, 5}, "abandoned write may or may not land");
    model.write_settle(second, 600.0);
    expect_legal(line, 650.0, 660.0, lat, '{4, 5}, "abandoned write stays optional");
    third = model.write_sent(line, fill(6), 700.0, bw, 1'b0);
    model.write_done(line, third, 720.0);
    expect_legal(line, 730.0, 740.0, lat, '{6}, "a later write hides the abandoned one");

    // Reassign to host 1: zeros after the command, old data gone
    void'(model.command_start(command(EXTCMD_REASSIGN, 1, 5, 0), 800.0));
    model.command_end(850.0);
    expect_legal(line, 860.0, 870.0, stream_of(1, 0, CLASS_BW), '{0}, "reassign reads zero");
    expect_true(!model.settled_value(line, 900.0, value), "cleared line has no host value");

    // Write sent by the old owner just before the reassign, answered OK
    void'(model.command_start(command(EXTCMD_RELEASE, 1, 5, 0), 1000.0));
    model.command_end(1010.0);
    void'(model.command_start(command(EXTCMD_ADD, 2, 5, 0), 1100.0));
    first = model.write_sent(line, fill(7), 1090.0, stream_of(1, 0, CLASS_BW), 1'b1);
    model.write_done(line, first, 1105.0);
    model.command_end(1110.0);
    expect_legal(line, 1120.0, 1130.0, stream_of(2, 0, CLASS_BW), '{0},
                 "a clear hides writes of the old owner");

    // A write of the new owner sent after the release ended but just before
    // the Add command, and admitted once the extent was added
    void'(model.command_start(command(EXTCMD_RELEASE, 2, 5, 0), 1200.0));
    model.command_end(1210.0);
    second = model.write_sent(line, fill(8), 1295.0, stream_of(2, 0, CLASS_BW), 1'b1);
    void'(model.command_start(command(EXTCMD_ADD, 2, 5, 0), 1300.0));
    model.command_end(1310.0);
    model.write_done(line, second, 1330.0);
    expect_legal(line, 1340.0, 1350.0, stream_of(2, 0, CLASS_LAT), '{8},
                 "a write decoded after the Add comes after its clear");
    expect_true(model.settled_value(line, 1400.0, value) && value == fill(8),
                "settled value after the clear");
    expect_legal(line, 1296.0, 1350.0, stream_of(2, 0, CLASS_BW), '{8},
                 "same-stream read after that write");
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    model = new(DIRECT_PORTS);
    checks = 0;
    check_address_map();
    check_decode();
    check_commands();
    check_ordering();
    if (epm_log::errors != 0) $fatal(1, "%0d of %0d checks failed", epm_log::errors, checks);
    $display("%0d model checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
