// ============================================================================
// epm_qos_hint.sv  Per-host load hints
// ============================================================================

module epm_qos_hint
  import epm_pkg::*;
#(
    parameter int NHOSTS  = 4,
    parameter int COUNT_W = 6
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [     NHOSTS-1:0][        6:0] i_credits,
    input  logic [     NHOSTS-1:0]              i_cap_mode,
    input  logic [   2*NHOSTS-1:0][COUNT_W-1:0] i_queue_count,
    input  logic [   2*NHOSTS-1:0]              i_parked,
    input  logic [     NHOSTS-1:0]              i_in_profile,
    input  logic [SUBCHANNELS-1:0][  ENTRY_W:0] i_free_read,
    input  logic [SUBCHANNELS-1:0][  ENTRY_W:0] i_free_write,
    output logic [  MAX_HOSTS-1:0][ HINT_W-1:0] o_hint
);

  // ---- Thresholds ----
  // Queue levels are in quarters of the host's request credits, tracker levels
  // in free entries out of 256.
  localparam int QUEUE_MODERATE = 1;
  localparam int QUEUE_HEAVY = 2;
  localparam int QUEUE_SEVERE = 3;
  localparam int FREE_MODERATE = 64;
  localparam int FREE_HEAVY = 16;

  // ---- Input stage ----
  // Every input is registered here, so the hint of cycle n follows the state
  // of cycle n - 2 for all of them alike.
  logic [       8:0]            tracker_free_r;
  logic [NHOSTS-1:0][COUNT_W:0] pooled_r;
  logic [NHOSTS-1:0][      6:0] credits_r;
  logic [NHOSTS-1:0]            bw_out_r;
  logic [NHOSTS-1:0]            cap_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracker_free_r <= '0;
      pooled_r       <= '0;
      credits_r      <= '0;
      bw_out_r       <= '0;
      cap_mode_r     <= '0;
    end else begin
      tracker_free_r <= 9'(i_free_read[0]) + 9'(i_free_read[1]) + 9'(i_free_read[2]) +
          9'(i_free_read[3]) + 9'(i_free_write[0]) + 9'(i_free_write[1]) +
          9'(i_free_write[2]) + 9'(i_free_write[3]);
      for (int host = 0; host < NHOSTS; host++) begin
        pooled_r[host] <= (COUNT_W + 1)'(i_queue_count[2*host]) +
            (COUNT_W + 1)'(i_queue_count[2*host+1]) + (COUNT_W + 1)'(i_parked[2*host]) +
            (COUNT_W + 1)'(i_parked[2*host+1]);
        credits_r[host] <= i_credits[host];
        bw_out_r[host] <= ((i_queue_count[2*host] != '0) || i_parked[2*host]) &&
            !i_in_profile[host];
        cap_mode_r[host] <= i_cap_mode[host];
      end
    end
  end

  // ---- Tracker level ----
  logic [HINT_W-1:0] tracker_hint;

  always_comb begin
    tracker_hint = HINT_LIGHT;
    if (int'(tracker_free_r) < FREE_HEAVY) begin
      tracker_hint = HINT_HEAVY;
    end else if (int'(tracker_free_r) < FREE_MODERATE) begin
      tracker_hint = HINT_MODERATE;
    end
  end

  // ---- Per host ----
  logic [MAX_HOSTS-1:0][HINT_W-1:0] hint_r;

  for (genvar host = 0; host < MAX_HOSTS; host++) begin : g_host
    if (host < NHOSTS) begin : g_used
      logic [      10:0] quarters;
      logic [      10:0] credits;
      logic [HINT_W-1:0] queue_hint;
      logic [HINT_W-1:0] token_hint;
      logic [HINT_W-1:0] hint;

      assign quarters = 11'(pooled_r[host]) << 2;
      assign credits  = 11'(credits_r[host]);

      always_comb begin
        queue_hint = HINT_LIGHT;
        if (pooled_r[host] != '0) begin
          if (quarters >= credits * 11'(QUEUE_SEVERE)) begin
            queue_hint = HINT_SEVERE;
          end else if (quarters >= credits * 11'(QUEUE_HEAVY)) begin
            queue_hint = HINT_HEAVY;
          end else if (quarters >= credits * 11'(QUEUE_MODERATE)) begin
            queue_hint = HINT_MODERATE;
          end
        end

        // Bandwidth requests waiting out of profile
        token_hint = HINT_LIGHT;
        if (bw_out_r[host]) begin
          token_hint = cap_mode_r[host] ? HINT_HEAVY : HINT_MODERATE;
        end

        hint = queue_hint;
        if (token_hint > hint) begin
          hint = token_hint;
        end
        if (tracker_hint > hint) begin
          hint = tracker_hint;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          hint_r[host] <= HINT_LIGHT;
        end else begin
          hint_r[host] <= hint;
        end
      end
    end else begin : g_unused
      assign hint_r[host] = HINT_LIGHT;
    end
  end

  assign o_hint = hint_r;

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_tracker_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(tracker_free_r) <= 2 * SUBCHANNELS * PART_ENTRIES)
  else $error("epm_qos_hint: more free tracker entries than the tracker holds");
`endif

endmodule
