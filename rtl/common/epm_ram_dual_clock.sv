// ============================================================================
// epm_ram_dual_clock.sv  Dual-clock 1R1W RAM wrapper
// ============================================================================

module epm_ram_dual_clock #(
    parameter int WIDTH = 512,
    parameter int DEPTH = 8
) (
    input  logic                     i_wr_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_clk,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  localparam int MACRO_DEPTH = 32;
  localparam int MACRO_WIDTH = 46;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  // ---- Parameter checks ----
  if (WIDTH < 1) begin : g_bad_width
    $error("epm_ram_dual_clock: WIDTH must be at least 1");
  end
  if ((DEPTH < 2) || (DEPTH > MACRO_DEPTH)) begin : g_bad_depth
    $error("epm_ram_dual_clock: DEPTH must be 2 to 32");
  end

  // ---- Implementation choice ----
  // As in the single-clock wrapper, arrays over 4,096 bits go to the
  // register-file macros, whose read and write ports have their own clocks.
`ifdef EPM_RAM_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;
`else
  localparam bit MACROS = 1'b0;
`endif

  if (!MACROS) begin : g_flops

    // ---- Array ----
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_wr_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // ---- Registered read ----
    always_ff @(posedge i_rd_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
    end

  end else begin : g_macros

    // ---- Macro columns ----
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [    PADDED_W-1:0] wr_data;
    logic [    PADDED_W-1:0] rd_data;
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [MACRO_ADDR_W-1:0] rd_word;

    assign wr_data = PADDED_W'(i_wr_data);
    assign wr_word = MACRO_ADDR_W'(i_wr_addr);
    assign rd_word = MACRO_ADDR_W'(i_rd_addr);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      fakeregfile_32x46 u_macro (
          .rclk     (i_rd_clk),
          .ren_in   (i_rd_en),
          .raddr_in (rd_word),
          .rdata_out(rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (i_wr_clk),
          .wen_in   (i_wr_en),
          .waddr_in (wr_word),
          .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end

    if (PADDED_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rd_data[PADDED_W-1:WIDTH];
    end

    assign o_rd_data = rd_data[WIDTH-1:0];

  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_wr_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH)
  else $error("epm_ram_dual_clock: write address beyond DEPTH");

  a_rd_addr_range :
  assert property (@(posedge i_rd_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH)
  else $error("epm_ram_dual_clock: read address beyond DEPTH");
`endif

endmodule
