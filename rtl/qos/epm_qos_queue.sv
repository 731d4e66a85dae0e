// ============================================================================
// epm_qos_queue.sv  Background request queue with next-cycle head
// ============================================================================

module epm_qos_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic             o_empty,
    output logic [WIDTH-1:0] o_data,

    // Head of the next cycle, kept or popped
    output logic             o_keep_valid,
    output logic [WIDTH-1:0] o_keep_data,
    output logic             o_next_valid,
    output logic [WIDTH-1:0] o_next_data
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  // ---- Parameter checks ----
  if (DEPTH < 2) begin : g_bad_depth
    $error("epm_qos_queue: DEPTH must be at least 2");
  end

  // ---- Entries ----
  // Entry 0 is the head and a pop shifts the others down, so the head of the
  // next cycle is one of two registers or the pushed data.
  logic [  WIDTH-1:0] entry_r [DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic               pop;
  logic [COUNT_W-1:0] write_index;

  assign pop         = i_pop && (count_r != '0);
  assign write_index = pop ? count_r - COUNT_W'(1) : count_r;

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (i_push && (write_index == COUNT_W'(index))) begin
        entry_r[index] <= i_data;
      end else if (pop && (index < DEPTH - 1)) begin
        entry_r[index] <= entry_r[index+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_empty = (count_r == '0);
  assign o_data  = entry_r[0];

  // ---- Next head ----
  assign o_keep_valid = (count_r != '0) || i_push;
  assign o_keep_data  = (count_r == '0) ? i_data : entry_r[0];
  assign o_next_valid = (count_r > COUNT_W'(1)) || ((count_r == COUNT_W'(1)) && i_push);
  assign o_next_data  = (count_r == COUNT_W'(1)) ? i_data : entry_r[1];

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full || i_pop)
  else $error("epm_qos_queue: push into a full queue");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("epm_qos_queue: pop of an empty queue");
`endif

endmodule
