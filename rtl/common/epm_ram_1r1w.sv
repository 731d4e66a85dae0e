// ============================================================================
// epm_ram_1r1w.sv  One-read one-write RAM wrapper
// ============================================================================

module epm_ram_1r1w #(
    parameter int WIDTH = 512,
    parameter int DEPTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  // ---- Parameter checks ----
  if (WIDTH < 1) begin : g_bad_width
    $error("epm_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("epm_ram_1r1w: DEPTH must be at least 2");
  end

  // ---- Implementation choice ----
  // The flow refuses a flop array over 4,096 bits, so larger arrays go to the
  // asap7 register-file macros when EPM_RAM_MACROS is defined.
`ifdef EPM_RAM_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (WIDTH * DEPTH) > FLOP_MAX_BITS;
`else
  localparam bit MACROS = 1'b0;
`endif

  if (!MACROS) begin : g_flops

    // ---- Array ----
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    // ---- Registered read ----
    // A read of the address written in the same cycle returns the old data.
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
    end

  end else begin : g_macros

    // ---- Tiling ----
    // Narrow deep arrays pack FOLD words into one 64-bit macro word and write
    // one of them through the bit mask, which saves three quarters of the
    // macros on the 2,048 x 16 stamp RAM.
    localparam int FOLD = (DEPTH <= 64) ? 1 : (WIDTH <= 16) ? 4 : (WIDTH <= 32) ? 2 : 1;
    localparam int FOLD_W = (FOLD > 1) ? $clog2(FOLD) : 1;
    localparam int SLOT_BITS = (FOLD > 1) ? FOLD_W : 0;
    localparam int LINES = (DEPTH + FOLD - 1) / FOLD;
    localparam int LINE_W = WIDTH * FOLD;
    localparam int MACRO_DEPTH = (LINES <= 32) ? 32 : (LINES <= 64) ? 64 : 128;
    localparam int MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int COLUMNS = (LINE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (LINES + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    // ---- Address split ----
    logic [      FOLD_W-1:0] wr_slot;
    logic [      FOLD_W-1:0] rd_slot;
    logic [MACRO_ADDR_W-1:0] wr_word;
    logic [MACRO_ADDR_W-1:0] rd_word;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;

    if (FOLD > 1) begin : g_fold_addr
      assign wr_slot = i_wr_addr[FOLD_W-1:0];
      assign rd_slot = i_rd_addr[FOLD_W-1:0];
    end else begin : g_word_addr
      assign wr_slot = '0;
      assign rd_slot = '0;
    end

    assign wr_word = MACRO_ADDR_W'(i_wr_addr >> SLOT_BITS);
    assign rd_word = MACRO_ADDR_W'(i_rd_addr >> SLOT_BITS);

    if (ROWS > 1) begin : g_multi_row
      assign wr_row = ROW_W'(i_wr_addr >> (SLOT_BITS + MACRO_ADDR_W));
      assign rd_row = ROW_W'(i_rd_addr >> (SLOT_BITS + MACRO_ADDR_W));
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // ---- Write port ----
    // A folded line is written through the bit mask, where one slot compare
    // would drive the mask pins of every macro. The write is registered once
    // here, with the mask decoded for each row and slot, so each mask flop
    // drives the WIDTH pins of one slot in one row. A read of the word written
    // in the cycle before is served from the stage. The stage follows i_wr_en
    // every cycle, so it holds no write once the user has held i_wr_en low for
    // a cycle of its own reset.
    logic [        ROWS-1:0]               macro_wr_en;
    logic [MACRO_ADDR_W-1:0]               macro_wr_word;
    logic [        ROWS-1:0][PADDED_W-1:0] macro_wr_mask;
    logic [    PADDED_W-1:0]               macro_wr_data;
    logic                                  stage_hit;
    logic [       WIDTH-1:0]               stage_data;

    if (FOLD > 1) begin : g_staged
      logic [         ROWS-1:0]           stage_row_en_r;
      logic [         ROWS-1:0][FOLD-1:0] stage_mask_r;
      logic [ MACRO_ADDR_W-1:0]           stage_word_r;
      logic [$clog2(DEPTH)-1:0]           stage_addr_r;
      logic [        WIDTH-1:0]           stage_data_r;
      logic                               stage_valid_r;

      always_ff @(posedge i_clk) begin
        stage_valid_r <= i_wr_en;
        for (int row = 0; row < ROWS; row++) begin
          stage_row_en_r[row] <= i_wr_en && (wr_row == ROW_W'(row));
          for (int slot = 0; slot < FOLD; slot++) begin
            stage_mask_r[row][slot] <= i_wr_en && (wr_row == ROW_W'(row)) &&
                (wr_slot == FOLD_W'(slot));
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_wr_en) begin
          stage_word_r <= wr_word;
          stage_addr_r <= i_wr_addr;
          stage_data_r <= i_wr_data;
        end
      end

      assign macro_wr_en   = stage_row_en_r;
      assign macro_wr_word = stage_word_r;
      assign stage_hit     = stage_valid_r && (stage_addr_r == i_rd_addr);
      assign stage_data    = stage_data_r;

      for (genvar row = 0; row < ROWS; row++) begin : g_mask_row
        for (genvar slot = 0; slot < FOLD; slot++) begin : g_mask_slot
          assign macro_wr_mask[row][slot*WIDTH+:WIDTH] = {WIDTH{stage_mask_r[row][slot]}};
        end
        if (PADDED_W > LINE_W) begin : g_pad
          assign macro_wr_mask[row][PADDED_W-1:LINE_W] = '0;
        end
      end

      for (genvar slot = 0; slot < FOLD; slot++) begin : g_data_slot
        assign macro_wr_data[slot*WIDTH+:WIDTH] = stage_data_r;
      end
    end else begin : g_direct
      logic unused_slot;

      assign unused_slot = ^wr_slot;

      for (genvar row = 0; row < ROWS; row++) begin : g_row_en
        assign macro_wr_en[row] = i_wr_en && (wr_row == ROW_W'(row));
        assign macro_wr_mask[row][LINE_W-1:0] = '1;
        if (PADDED_W > LINE_W) begin : g_pad
          assign macro_wr_mask[row][PADDED_W-1:LINE_W] = '0;
        end
      end

      assign macro_wr_word             = wr_word;
      assign macro_wr_data[LINE_W-1:0] = i_wr_data;
      assign stage_hit                 = 1'b0;
      assign stage_data                = '0;
    end

    if (PADDED_W > LINE_W) begin : g_pad
      assign macro_wr_data[PADDED_W-1:LINE_W] = '0;
    end

    // ---- Macro array ----
    // Both ports are clocked by i_clk. The wrapper relies on the macro returning
    // the old word when one address is read and written on the same edge, as
    // the project's macro models do. A production register file without that
    // guarantee needs a one-cycle write delay with a bypass in this branch.
    logic [ROWS-1:0][PADDED_W-1:0] row_data;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;

      assign row_rd_en = i_rd_en && (rd_row == ROW_W'(row));

      if (PADDED_W > LINE_W) begin : g_pad
        logic unused_pad;
        assign unused_pad = ^row_data[row][PADDED_W-1:LINE_W];
      end

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (macro_wr_en[row]),
              .waddr_in (macro_wr_word),
              .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wr_mask[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (macro_wr_en[row]),
              .waddr_in (macro_wr_word),
              .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wr_mask[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_word),
              .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (i_clk),
              .wen_in   (macro_wr_en[row]),
              .waddr_in (macro_wr_word),
              .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wr_mask[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // ---- Read select ----
    // The macros hold their output while not read, and the select registers
    // load only on a read, so o_rd_data holds between reads as in the flop array.
    logic [ ROW_W-1:0] rd_row_r;
    logic [FOLD_W-1:0] rd_slot_r;
    logic              rd_stage_r;
    logic [ WIDTH-1:0] rd_stage_data_r;
    logic [LINE_W-1:0] rd_line;

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r        <= rd_row;
        rd_slot_r       <= rd_slot;
        rd_stage_r      <= stage_hit;
        rd_stage_data_r <= stage_data;
      end
    end

    assign rd_line   = row_data[rd_row_r][LINE_W-1:0];
    assign o_rd_data = rd_stage_r ? rd_stage_data_r : rd_line[rd_slot_r*WIDTH+:WIDTH];

  end

  // ---- Assertions ----
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH)
  else $error("epm_ram_1r1w: write address beyond DEPTH");

  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH)
  else $error("epm_ram_1r1w: read address beyond DEPTH");
`endif

endmodule
