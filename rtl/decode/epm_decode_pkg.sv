// ============================================================================
// epm_decode_pkg.sv  Decoder and extent manager internal types
// ============================================================================

package epm_decode_pkg;

  import epm_pkg::*;

  // ---- Device line address ----
  localparam int LINE_OFFSET_W = 6;
  localparam int DLINE_W = DADDR_W - LINE_OFFSET_W;

  // ---- Device address map ----
  // The interleave and bank hash live here only, so that the forward map and
  // its inverse for error capture cannot drift apart.
  localparam int EXT_OFFSET_W = 28;

  typedef struct packed {
    logic [SC_W-1:0]     sc;
    epm_dram_addr_t      dram;
    logic [REGION_W-1:0] region;
  } epm_dram_fields_t;

  function automatic epm_dram_fields_t epm_dram_fields(logic [DLINE_W-1:0] line);
    logic             [DADDR_W-1:LINE_OFFSET_W] daddr;
    epm_dram_fields_t                           fields;
    daddr            = line;
    fields.sc        = daddr[9:8];
    fields.dram.col  = {daddr[16:13], daddr[7:6]};
    fields.dram.bg   = daddr[12:10] ^ daddr[24:22];
    fields.dram.bank = daddr[18:17] ^ daddr[21:20];
    fields.dram.rank = daddr[19];
    fields.dram.row  = daddr[36:20];
    fields.region    = daddr[27:16];
    return fields;
  endfunction

  // Byte offset within the extent (bits 27:6) rebuilt from the DRAM fields
  function automatic logic [EXT_OFFSET_W-1:LINE_OFFSET_W] epm_extent_offset(logic [SC_W-1:0] sc,
                                                                            epm_dram_addr_t dram);
    logic [EXT_OFFSET_W-1:LINE_OFFSET_W] offset;
    offset[7:6]   = dram.col[1:0];
    offset[9:8]   = sc;
    offset[12:10] = dram.bg ^ dram.row[4:2];
    offset[16:13] = dram.col[5:2];
    offset[18:17] = dram.bank ^ dram.row[1:0];
    offset[19]    = dram.rank;
    offset[27:20] = dram.row[7:0];
    return offset;
  endfunction

  // ---- Clear engine ----
  localparam int REGION_LINE_W = 10;
  localparam int SLOT_W = CLEAR_SLOT_W;

  // Line of the k-th zero write of a region, as address bits 15:6. The
  // subchannel turns fastest and the bank group next, so that writes to one
  // subchannel never meet tCCD_L.
  function automatic logic [REGION_LINE_W-1:0] epm_clear_line(logic [REGION_LINE_W-1:0] count);
    return {count[9:7], count[4:2], count[1:0], count[6:5]};
  endfunction

  typedef logic [SLOT_W-1:0] epm_slot_t;

  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_RESERVED = 2'd1,
    SLOT_ACTIVE   = 2'd2
  } epm_slot_state_e;

  // Slot request from the command sequencer
  typedef struct packed {
    logic           valid;
    epm_slot_t      slot;
    epm_extent_id_t extent;
  } epm_slot_cmd_t;

  // Walk through one region, count as in epm_clear_line
  typedef struct packed {
    logic                     busy;
    epm_slot_t                slot;
    logic [REGION_W-1:0]      region;
    logic [REGION_LINE_W-1:0] count;
  } epm_clear_cursor_t;

  // Zero write waiting for its admission report
  typedef struct packed {
    epm_slot_t           slot;
    logic [REGION_W-1:0] region;
    logic                last;
  } epm_clear_write_t;

  // ---- Command sequencer ----
  typedef enum logic [1:0] {
    CMD_IDLE  = 2'd0,
    CMD_EVAL  = 2'd1,
    CMD_STOP  = 2'd2,
    CMD_DRAIN = 2'd3
  } epm_cmd_state_e;

endpackage
