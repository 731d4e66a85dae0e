// ============================================================================
// epm_secded_ref_pkg.sv  Reference SEC-DED code for data path tests
// ============================================================================

package epm_secded_ref_pkg;

  import epm_pkg::*;

  // Written from the code definition: data bit 8m+i has the weight-3 group
  // pattern m rotated left by i, check bit r has the column 1 << r, and the
  // syndrome is the sum of the columns of every set bit of the beat.
  localparam logic [7:0] GROUP_PATTERN[4] = '{
      8'b0000_0111,
      8'b0000_1011,
      8'b0001_0011,
      8'b0001_0101
  };

  function automatic logic [7:0] ref_column(input int position);
    logic [7:0] pattern;
    int         turn;
    if (position >= DATA_BEAT_W) return 8'(1) << (position - DATA_BEAT_W);
    pattern = GROUP_PATTERN[position/8];
    turn    = position % 8;
    return 8'((pattern << turn) | (pattern >> (8 - turn)));
  endfunction

  function automatic logic [7:0] ref_syndrome(input epm_beat_t beat);
    logic [7:0] syndrome;
    syndrome = '0;
    for (int position = 0; position < BEAT_W; position++) begin
      if (beat[position]) syndrome ^= ref_column(position);
    end
    return syndrome;
  endfunction

  function automatic epm_beat_t ref_encode(input logic [DATA_BEAT_W-1:0] data);
    epm_beat_t beat;
    beat = {8'h00, data};
    beat[BEAT_W-1:DATA_BEAT_W] = ref_syndrome(beat);
    return beat;
  endfunction

  // Bit position that a syndrome names, or -1 when none does
  function automatic int ref_locate(input logic [7:0] syndrome);
    for (int position = 0; position < BEAT_W; position++) begin
      if (ref_column(position) == syndrome) return position;
    end
    return -1;
  endfunction

  function automatic epm_burst_t ref_encode_line(input epm_line_t line);
    epm_burst_t burst;
    for (int k = 0; k < BURST_BEATS; k++) burst[k] = ref_encode(line[k*DATA_BEAT_W+:DATA_BEAT_W]);
    return burst;
  endfunction

endpackage
