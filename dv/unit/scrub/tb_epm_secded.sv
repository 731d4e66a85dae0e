// ============================================================================
// tb_epm_secded.sv  SEC-DED columns and single-bit syndromes
// ============================================================================

module tb_epm_secded;

  import epm_pkg::*;
  import epm_secded_pkg::*;
  import epm_tb_util_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int CHECKS = BEAT_W - DATA_BEAT_W;
  localparam int RANDOM_LINES = 64;
  localparam int DOUBLE_TRIALS = 4000;
  localparam longint WATCHDOG_TIME = 10000000;

  // Data columns as printed in the specification, section 5.1, row m holding
  // data bits 8m to 8m + 7. Typed from the table, not taken from the package.
  // verilog_format: off
  localparam logic [7:0] SPEC_COLUMNS[4][8] = '{
      '{8'h07, 8'h0E, 8'h1C, 8'h38, 8'h70, 8'hE0, 8'hC1, 8'h83},
      '{8'h0B, 8'h16, 8'h2C, 8'h58, 8'hB0, 8'h61, 8'hC2, 8'h85},
      '{8'h13, 8'h26, 8'h4C, 8'h98, 8'h31, 8'h62, 8'hC4, 8'h89},
      '{8'h15, 8'h2A, 8'h54, 8'hA8, 8'h51, 8'hA2, 8'h45, 8'h8A}
  };
  // verilog_format: on

  function automatic logic [CHECKS-1:0] spec_column(input int bit_index);
    return SPEC_COLUMNS[bit_index/8][bit_index%8];
  endfunction

  // Check bits of the specification's rule, for the expected values
  function automatic logic [CHECKS-1:0] spec_check(input logic [DATA_BEAT_W-1:0] data);
    logic [CHECKS-1:0] check_bits;
    check_bits = '0;
    for (int j = 0; j < DATA_BEAT_W; j++) begin
      if (data[j]) check_bits ^= spec_column(j);
    end
    return check_bits;
  endfunction

  initial watchdog("tb_epm_secded", WATCHDOG_TIME);

  // ==========================================================================
  // Encoder and decoder
  // ==========================================================================

  epm_line_t                                 enc_line;
  epm_burst_t                                enc_burst;
  epm_burst_t                                dec_burst;
  logic       [BURST_BEATS-1:0][CHECK_W-1:0] dec_syndrome;
  epm_line_t                                 dec_line;
  logic       [BURST_BEATS-1:0]              beat_error;
  logic       [BURST_BEATS-1:0]              beat_uncorrectable;

  epm_secded_enc u_enc (
      .i_line (enc_line),
      .o_burst(enc_burst)
  );

  for (genvar k = 0; k < BURST_BEATS; k++) begin : g_syndrome
    assign dec_syndrome[k] = secded_syndrome(dec_burst[k]);
  end

  epm_secded_dec u_dec (
      .i_burst             (dec_burst),
      .i_syndrome          (dec_syndrome),
      .o_line              (dec_line),
      .o_beat_error        (beat_error),
      .o_beat_uncorrectable(beat_uncorrectable)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  epm_rng rng;

  function automatic epm_line_t random_line();
    epm_line_t line;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      line[w*32+:32] = rng.next();
    end
    return line;
  endfunction

  // Encodes a line, flips the given beat bits and decodes the burst
  task automatic round_trip(input epm_line_t line, input epm_burst_t flips);
    enc_line = line;
    #1;
    dec_burst = enc_burst ^ flips;
    #1;
  endtask

  initial begin
    int                      weight;
    int                      covered [CHECKS];
    int                      flipped [     2];
    int                      beat;
    epm_line_t               line;
    epm_burst_t              flips;
    logic       [CHECKS-1:0] column;
    int                      singles;
    int                      doubles;

    rng = new(32'h5ecd_ed01);
    enc_line = '0;
    dec_burst = '0;
    singles = 0;
    doubles = 0;

    // ---- Table as printed ----
    // Odd weight, distinct, not a check-bit column, twelve data bits per row
    foreach (covered[r]) covered[r] = 0;
    for (int j = 0; j < DATA_BEAT_W; j++) begin
      column = spec_column(j);
      weight = $countones(column);
      check(weight == 3, $sformatf("specification column of data bit %0d has weight %0d", j, weight
            ));
      for (int i = 0; i < j; i++) begin
        check(spec_column(i) != column, $sformatf(
              "specification columns of data bits %0d and %0d are equal", i, j));
      end
      for (int r = 0; r < CHECKS; r++) begin
        if (column[r]) covered[r]++;
      end
    end
    foreach (covered[r]) begin
      check(covered[r] == 12, $sformatf(
            "check bit %0d covers %0d data bits, expected 12", r, covered[r]));
    end

    // ---- Zero data ----
    round_trip('0, '0);
    check(enc_burst == '0, "all-zero data encoded with nonzero check bits");
    check(beat_error == '0 && dec_line == '0, "all-zero burst decoded with an error");

    // ---- Encoder columns ----
    // Data with one bit set encodes to that bit's column in every beat
    for (int j = 0; j < DATA_BEAT_W; j++) begin
      line = '0;
      for (int k = 0; k < BURST_BEATS; k++) line[k*DATA_BEAT_W+j] = 1'b1;
      round_trip(line, '0);
      for (int k = 0; k < BURST_BEATS; k++) begin
        check(enc_burst[k][BEAT_W-1:DATA_BEAT_W] == spec_column(j), $sformatf(
              "data bit %0d of beat %0d encoded to check bits %h, expected column %h",
              j,
              k,
              enc_burst[k][BEAT_W-1:DATA_BEAT_W],
              spec_column(
                  j
              )
              ));
      end
    end

    // ---- Encoder on random data ----
    for (int n = 0; n < RANDOM_LINES; n++) begin
      line = random_line();
      round_trip(line, '0);
      for (int k = 0; k < BURST_BEATS; k++) begin
        check(enc_burst[k] == {spec_check(line[k*DATA_BEAT_W+:DATA_BEAT_W]
              ), line[k*DATA_BEAT_W+:DATA_BEAT_W]}, $sformatf(
              "beat %0d of random line %0d encoded to %h", k, n, enc_burst[k]));
      end
      check(beat_error == '0 && dec_line == line, $sformatf(
            "clean random line %0d decoded with an error", n));
    end

    // ---- Single-bit syndromes ----
    // Every data and check bit of every beat, on random data
    for (int position = 0; position < BEAT_W; position++) begin
      column = (position < DATA_BEAT_W) ? spec_column(position) :
          CHECKS'(1) << (position - DATA_BEAT_W);
      for (int k = 0; k < BURST_BEATS; k++) begin
        line = random_line();
        flips = '0;
        flips[k][position] = 1'b1;
        round_trip(line, flips);
        check(dec_syndrome[k] == column, $sformatf(
              "bit %0d of beat %0d flipped gave syndrome %h, expected %h",
              position,
              k,
              dec_syndrome[k],
              column
              ));
        check(beat_error == (BURST_BEATS'(1) << k) && beat_uncorrectable == '0, $sformatf(
              "bit %0d of beat %0d flipped gave error flags %h and uncorrectable %h",
              position,
              k,
              beat_error,
              beat_uncorrectable
              ));
        check(dec_line == line, $sformatf(
              "bit %0d of beat %0d flipped was not corrected", position, k));
        singles++;
      end
    end

    // ---- Double-bit errors ----
    // Any two bits of one beat are detected and left uncorrected
    for (int n = 0; n < DOUBLE_TRIALS; n++) begin
      line       = random_line();
      beat       = int'(rng.below(BURST_BEATS));
      flipped[0] = int'(rng.below(BEAT_W));
      do flipped[1] = int'(rng.below(BEAT_W)); while (flipped[1] == flipped[0]);
      flips = '0;
      flips[beat][flipped[0]] = 1'b1;
      flips[beat][flipped[1]] = 1'b1;
      round_trip(line, flips);
      check(dec_syndrome[beat] != '0 && beat_uncorrectable == (BURST_BEATS'(1) << beat), $sformatf(
            "bits %0d and %0d of beat %0d flipped gave uncorrectable flags %h",
            flipped[0],
            flipped[1],
            beat,
            beat_uncorrectable
            ));
      doubles++;
    end

    $display("tb_epm_secded: %0d single-bit syndromes and %0d double-bit errors checked", singles,
             doubles);
    finish_test();
  end

endmodule
