// ============================================================================
// epm_decode_pkg.sv  Decoder and extent manager internal types
// ============================================================================

package epm_decode_pkg;

  import epm_pkg::*;

  // ---- Device line address ----
  localparam int LINE_OFFSET_W = 6;
  localparam int DLINE_W = DADDR_W - LINE_OFFSET_W;

  // ---- Clear engine ----
  localparam int REGION_LINE_W = 10;
  localparam int SLOT_W = $clog2(CLEAR_SLOTS);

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

  // Walk position inside one slot
  typedef struct packed {
    logic                     busy;
    epm_slot_t                slot;
    logic [REGION_W-1:0]      region;
    logic [REGION_LINE_W-1:0] line;
    logic                     demand;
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
