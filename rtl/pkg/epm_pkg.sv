// ============================================================================
// epm_pkg.sv  Shared types, widths and enumerations
// ============================================================================

package epm_pkg;

  // ---- Build sizes ----
  localparam int DIRECT_PORTS = 4;
  localparam int SWITCHED_LANES = 2;
  localparam int MAX_HOSTS = 16;
  localparam int HOST_ID_W = 4;
  localparam int SUBCHANNELS = 4;
  localparam int SC_W = 2;
  localparam int RANKS = 2;
  localparam int BANK_GROUPS = 8;
  localparam int BANKS_PER_BG = 4;
  localparam int BANKS = RANKS * BANK_GROUPS * BANKS_PER_BG;
  localparam int BANK_ID_W = 6;

  // ---- Host message ----
  // EPM_SIZE_REDUCED selects the smaller set used for the gate-level netlist.
  // It keeps the DRAM geometry, the address map and the register map.
`ifdef EPM_SIZE_REDUCED
  localparam int TAG_W = 5;
  localparam int TAGS = 32;
`else
  localparam int TAG_W = 7;
  localparam int TAGS = 128;
`endif
  localparam int HADDR_W = 42;
  localparam int LINE_BITS = 512;
  localparam int OPC_W = 3;
  localparam int STATUS_W = 2;
  localparam int HINT_W = 2;
  localparam int POOL_DIRECT = 32;
  localparam int POOL_SWITCHED = 64;
`ifdef EPM_SIZE_REDUCED
  localparam int RSPBUF_DIRECT = 32;
  localparam int RSPBUF_SWITCHED = 64;
`else
  localparam int RSPBUF_DIRECT = 128;
  localparam int RSPBUF_SWITCHED = 256;
`endif

  typedef logic [LINE_BITS-1:0] epm_line_t;
  typedef logic [TAG_W-1:0] epm_tag_t;
  typedef logic [HOST_ID_W-1:0] epm_host_t;
  typedef logic [HADDR_W-1:0] epm_haddr_t;

  localparam logic [OPC_W-1:0] OPC_READ = 3'd1;
  localparam logic [OPC_W-1:0] OPC_WRITE = 3'd2;

  typedef enum logic {
    CLASS_BW  = 1'b0,
    CLASS_LAT = 1'b1
  } epm_class_e;

  typedef enum logic [STATUS_W-1:0] {
    STS_OK        = 2'd0,
    STS_MALFORMED = 2'd1,
    STS_ACCESS    = 2'd2,
    STS_ABORT     = 2'd3
  } epm_status_e;

  typedef struct packed {
    logic [OPC_W-1:0] opcode;
    epm_host_t        host;
    epm_tag_t         tag;
    epm_class_e       cls;
    epm_haddr_t       addr;
    epm_line_t        data;
  } epm_req_msg_t;

  typedef struct packed {
    logic [OPC_W-1:0]  opcode;
    epm_host_t         host;
    epm_tag_t          tag;
    epm_status_e       status;
    logic              poison;
    logic [HINT_W-1:0] hint;
    epm_line_t         data;
  } epm_rsp_msg_t;

  typedef struct packed {
    epm_host_t  host;
    epm_class_e cls;
  } epm_credit_t;

  // ---- Device address ----
  // Device byte address bits: [7:6] line in granule, [9:8] subchannel,
  // [13:10] column high, [15:14] bank, [18:16] bank group, [19] rank,
  // [36:20] row, [36:28] extent, [27:16] clear region.
  localparam int DADDR_W = 37;
  localparam int EXTENTS = 512;
  localparam int EXTENT_W = 9;
  localparam int REGIONS = 4096;
  localparam int REGION_W = 12;
  localparam int ROW_W = 17;
  localparam int COL_W = 6;
  localparam int BG_W = 3;
  localparam int BANK_W = 2;
  localparam int HOST_EXT_W = 20;
  localparam int RANGES = 8;
  localparam int CLEAR_SLOTS = 4;
  localparam int EXT_COUNT_W = 10;

  typedef logic [EXTENT_W-1:0] epm_extent_id_t;

  typedef struct packed {
    logic              rank;
    logic [BG_W-1:0]   bg;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } epm_dram_addr_t;

  localparam int LINE_ID_W = $bits(epm_dram_addr_t);

  // ---- Extents and ranges ----
  typedef enum logic [1:0] {
    EXT_FREE     = 2'd0,
    EXT_ACTIVE   = 2'd1,
    EXT_DRAINING = 2'd2,
    EXT_CLEARING = 2'd3
  } epm_ext_state_e;

  typedef struct packed {
    epm_ext_state_e state;
    epm_host_t      owner;
    logic           dirty;
  } epm_extent_t;

  typedef struct packed {
    logic                   valid;
    logic [HOST_EXT_W-1:0]  base;
    logic [EXT_COUNT_W-1:0] count;
    epm_extent_id_t         extent;
  } epm_range_t;

  typedef epm_range_t [RANGES-1:0] epm_host_ranges_t;

  typedef enum logic [2:0] {
    EXTCMD_NONE     = 3'd0,
    EXTCMD_ADD      = 3'd1,
    EXTCMD_RELEASE  = 3'd2,
    EXTCMD_REASSIGN = 3'd3
  } epm_extcmd_e;

  typedef enum logic [3:0] {
    EXTRES_OK      = 4'd0,
    EXTRES_INVALID = 4'd1,
    EXTRES_BUSY    = 4'd2,
    EXTRES_PENDING = 4'd15
  } epm_extres_e;

  typedef struct packed {
    epm_extcmd_e    op;
    logic           clear;
    epm_host_t      host;
    epm_extent_id_t extent;
  } epm_extcmd_t;

  // ---- Decoded request ----
  typedef enum logic [1:0] {
    SRC_HOST  = 2'd0,
    SRC_CLEAR = 2'd1,
    SRC_SCRUB = 2'd2
  } epm_source_e;

  localparam int LANES_MAX = 4;
  localparam int LANE_W = 2;

  typedef logic [LANE_W-1:0] epm_lane_t;

  typedef struct packed {
    epm_source_e           source;
    logic                  is_write;
    epm_class_e            cls;
    epm_lane_t             lane;
    epm_host_t             host;
    epm_tag_t              tag;
    logic [SC_W-1:0]       sc;
    epm_dram_addr_t        dram;
    epm_extent_id_t        extent;
    logic [REGION_W-1:0]   region;
    logic                  uncleared;
    // Read of the line of the last write of its host and class, set at pool entry
    logic                  same_line;
    // Decoded before a Release or Reassign of its extent, set in the pool
    logic                  stale;
    // Host address bits 47:28, for error capture after decode
    logic [HOST_EXT_W-1:0] haddr_high;
  } epm_dec_req_t;

  typedef logic [REGIONS-1:0] epm_clear_map_t;

  // Region of a clearing extent, demanded or finished
  typedef struct packed {
    logic                valid;
    epm_extent_id_t      extent;
    logic [REGION_W-1:0] region;
  } epm_region_evt_t;

  // Extent table and clear map writes of one cycle, for forwarding into
  // registered reads. A finish makes its extent Active and clean, and a map
  // start empties the map of its slot.
  localparam int CLEAR_SLOT_W = $clog2(CLEAR_SLOTS);

  typedef struct packed {
    logic                    entry_write;
    epm_extent_id_t          entry_extent;
    epm_extent_t             entry;
    logic                    finish;
    epm_extent_id_t          finish_extent;
    logic                    flip;
    epm_extent_id_t          flip_extent;
    logic                    map_start;
    logic [CLEAR_SLOT_W-1:0] map_start_slot;
    logic                    map_set;
    logic [CLEAR_SLOT_W-1:0] map_set_slot;
    logic [REGION_W-1:0]     map_set_region;
  } epm_ext_update_t;

  // ---- Transaction IDs ----
`ifdef EPM_SIZE_REDUCED
  localparam int PART_ENTRIES = 8;
  localparam int ENTRY_W = 3;
`else
  localparam int PART_ENTRIES = 32;
  localparam int ENTRY_W = 5;
`endif
  localparam int TRACKER_ENTRIES = SUBCHANNELS * 2 * PART_ENTRIES;

  typedef logic [ENTRY_W-1:0] epm_entry_t;

  typedef struct packed {
    logic [SC_W-1:0] sc;
    logic            is_write;
    epm_entry_t      index;
  } epm_tid_t;

  // ---- PHY interface ----
  localparam int SLOTS = 4;
  localparam int BEAT_W = 40;
  localparam int DATA_BEAT_W = 32;
  localparam int BEATS_PER_CYCLE = 8;
  localparam int BURST_BEATS = 16;
  localparam int MR_ADDR_W = 8;
  localparam int MR_DATA_W = 8;

  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_PRE   = 4'd4,
    CMD_PREAB = 4'd5,
    CMD_PRESB = 4'd6,
    CMD_REFAB = 4'd7,
    CMD_REFSB = 4'd8,
    CMD_MRW   = 4'd9,
    CMD_MPC   = 4'd10
  } epm_cmd_e;

  typedef struct packed {
    epm_cmd_e             cmd;
    logic                 rank;
    logic [BG_W-1:0]      bg;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic                 ap;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
  } epm_phy_cmd_t;

  typedef epm_phy_cmd_t [SLOTS-1:0] epm_phy_slots_t;
  typedef logic [BEAT_W-1:0] epm_beat_t;
  typedef epm_beat_t [BEATS_PER_CYCLE-1:0] epm_phy_beats_t;
  typedef epm_beat_t [BURST_BEATS-1:0] epm_burst_t;

  function automatic logic epm_cmd_two_slot(epm_cmd_e cmd);
    return (cmd == CMD_ACT) || (cmd == CMD_RD) || (cmd == CMD_WR) || (cmd == CMD_MRW);
  endfunction

  // ---- DRAM timing set, in DRAM clocks ----
  localparam int TIM_W = 8;
  localparam int TIM_LONG_W = 12;
  localparam int REFI_W = 16;

  typedef struct packed {
    logic [TIM_W-1:0]      t_rcd;
    logic [TIM_W-1:0]      t_rp;
    logic [TIM_W-1:0]      t_ras;
    logic [TIM_W-1:0]      t_rc;
    logic [TIM_W-1:0]      t_rrd_s;
    logic [TIM_W-1:0]      t_rrd_l;
    logic [TIM_W-1:0]      t_faw;
    logic [TIM_W-1:0]      t_rtp;
    logic [TIM_W-1:0]      t_ccd_s;
    logic [TIM_W-1:0]      t_ccd_l;
    logic [TIM_W-1:0]      t_ccd_l_wr;
    logic [TIM_W-1:0]      t_wr;
    logic [TIM_W-1:0]      t_wtr_s;
    logic [TIM_W-1:0]      t_wtr_l;
    logic [TIM_W-1:0]      t_rtw;
    logic [TIM_W-1:0]      t_rtrs;
    logic [TIM_W-1:0]      cl;
    logic [TIM_W-1:0]      cwl;
    logic [TIM_W-1:0]      t_refsbrd;
    logic [TIM_W-1:0]      rd_lat;
    logic [TIM_W-1:0]      wr_lat;
    logic [TIM_LONG_W-1:0] t_rfc;
    logic [TIM_LONG_W-1:0] t_rfcsb;
  } epm_timing_t;

  typedef struct packed {
    logic              enable;
    logic              same_bank;
    logic [REFI_W-1:0] t_refi;
    logic [3:0]        postpone_max;
  } epm_refresh_cfg_t;

  typedef struct packed {
    logic [5:0]  wr_high;
    logic [5:0]  wr_low;
    logic [11:0] rd_age_cap;
    logic [11:0] wr_age_cap;
    logic [7:0]  page_min;
    logic [7:0]  page_max;
    logic        page_adaptive;
  } epm_sched_cfg_t;

  // ---- QoS settings ----
  typedef struct packed {
    logic        lat_enable;
    logic        cap_mode;
    logic [15:0] token_rate;
    logic [15:0] token_depth;
    logic [8:0]  read_limit;
    logic [5:0]  credits_lat;
    logic [5:0]  credits_bw;
  } epm_qos_host_t;

  typedef struct packed {
    logic [4:0]  rsv_read;
    logic [4:0]  rsv_write;
    logic [15:0] clear_min_rate;
    logic [15:0] scrub_min_rate;
  } epm_qos_global_t;

  // ---- Firmware command queue ----
  typedef enum logic [2:0] {
    FW_MRW   = 3'd0,
    FW_MPC   = 3'd1,
    FW_PREAB = 3'd2,
    FW_REFAB = 3'd3,
    FW_WAIT  = 3'd4
  } epm_fw_op_e;

  typedef struct packed {
    epm_fw_op_e           op;
    logic                 rank;
    logic [MR_ADDR_W-1:0] mr_addr;
    logic [MR_DATA_W-1:0] mr_data;
    logic [11:0]          wait_cycles;
  } epm_fw_cmd_t;

  // ---- Error reports ----
  typedef enum logic [1:0] {
    ERR_CE        = 2'd0,
    ERR_UE        = 2'd1,
    ERR_ACCESS    = 2'd2,
    ERR_MALFORMED = 2'd3
  } epm_err_kind_e;

  localparam int SYND_W = 8;

  typedef struct packed {
    logic              valid;
    epm_err_kind_e     kind;
    logic              scrub;
    logic [SC_W-1:0]   sc;
    epm_dram_addr_t    dram;
    logic [SYND_W-1:0] syndrome;
    epm_entry_t        entry;
    epm_host_t         host;
    epm_haddr_t        haddr;
  } epm_err_report_t;

  // ---- Inter-unit bundles ----
  // Short response: error, write completion or stage B reject
  typedef struct packed {
    logic             valid;
    epm_lane_t        lane;
    logic [OPC_W-1:0] opcode;
    epm_host_t        host;
    epm_tag_t         tag;
    epm_status_e      status;
  } epm_short_rsp_t;

  // Pool slot freed, one request credit to return
  typedef struct packed {
    logic       valid;
    epm_lane_t  lane;
    epm_host_t  host;
    epm_class_e cls;
  } epm_credit_evt_t;

  // Read data line from tracker to a port lane
  typedef struct packed {
    epm_host_t  host;
    epm_tag_t   tag;
    epm_class_e cls;
    logic       poison;
    epm_line_t  data;
  } epm_line_rsp_t;

  // Host read retired, for the outstanding-read limit
  typedef struct packed {
    logic      valid;
    epm_host_t host;
  } epm_retire_evt_t;

  // New queue entry from admission stage B
  typedef struct packed {
    logic           valid;
    logic           is_write;
    epm_entry_t     index;
    epm_dram_addr_t dram;
    epm_class_e     cls;
  } epm_sched_alloc_t;

  // Column command issued, back to the tracker
  typedef struct packed {
    logic       valid;
    logic       is_write;
    epm_entry_t index;
  } epm_col_issue_t;

  // Scheduled command with its DRAM-clock slot
  typedef struct packed {
    logic         valid;
    logic [1:0]   slot;
    epm_phy_cmd_t cmd;
    logic         is_write;
    epm_entry_t   index;
  } epm_sched_cmd_t;

  // Next-cycle readiness of one bank
  typedef struct packed {
    logic             open;
    logic [ROW_W-1:0] row;
    logic             act_ok;
    logic [1:0]       act_slot;
    logic             pre_ok;
    logic [1:0]       pre_slot;
    logic             rd_ok;
    logic [1:0]       rd_slot;
    logic             wr_ok;
    logic [1:0]       wr_slot;
    logic             page_expired;
    logic             page_keep;
  } epm_bank_ready_t;

  typedef epm_bank_ready_t [BANKS-1:0] epm_bank_vec_t;

  // Per-rank readiness for refresh commands
  typedef struct packed {
    logic                    refab_ok;
    logic [1:0]              refab_slot;
    logic [BANKS_PER_BG-1:0] refsb_ok;
    logic [1:0]              refsb_slot;
  } epm_rank_ready_t;

  typedef epm_rank_ready_t [RANKS-1:0] epm_rank_vec_t;

  // Refresh request to the scheduler
  typedef struct packed {
    logic              valid;
    logic              same_bank;
    logic              rank;
    logic [BANK_W-1:0] bank;
    logic              urgent;
  } epm_ref_req_t;

  // Latency-class read waiting, by rank and bank index
  typedef logic [RANKS*BANKS_PER_BG-1:0] epm_lat_wait_t;

  // Firmware command to the scheduler
  typedef struct packed {
    logic         valid;
    epm_phy_cmd_t cmd;
  } epm_fw_issue_t;

  // Read served inside the block: forward copy or zero fill
  typedef struct packed {
    logic       valid;
    logic       zero;
    epm_entry_t read_index;
    epm_entry_t write_index;
  } epm_local_rd_t;

  // Write data into a write-buffer slot
  typedef struct packed {
    logic       valid;
    epm_entry_t index;
    epm_line_t  data;
  } epm_wb_write_t;

  // Write-buffer read for the PHY
  typedef struct packed {
    logic       valid;
    epm_entry_t index;
  } epm_slot_evt_t;

  // Aligned read burst from the PHY interface
  typedef struct packed {
    logic           valid;
    epm_entry_t     index;
    epm_dram_addr_t dram;
    epm_burst_t     burst;
  } epm_rd_burst_t;

  // Checked line from the data path
  typedef struct packed {
    epm_entry_t index;
    logic       poison;
    logic       corrected;
    epm_line_t  data;
  } epm_dp_line_t;

  // Scrub line back from the tracker
  typedef struct packed {
    logic            valid;
    logic [SC_W-1:0] sc;
    epm_dram_addr_t  dram;
    logic            poison;
    logic            corrected;
    logic            cancelled;
    epm_line_t       data;
  } epm_scrub_line_t;

  // Extent command status
  typedef struct packed {
    logic        busy;
    epm_extres_e result;
  } epm_extcmd_status_t;

  // Error counters and capture
  localparam int ERR_COUNT_W = 16;

  typedef struct packed {
    logic [ERR_COUNT_W-1:0] ce;
    logic [ERR_COUNT_W-1:0] ue;
    logic [ERR_COUNT_W-1:0] access;
    logic [ERR_COUNT_W-1:0] malformed;
    logic [ERR_COUNT_W-1:0] scrub_ce;
    logic [ERR_COUNT_W-1:0] scrub_ue;
  } epm_err_counts_t;

  // Counter clears, capture re-arm and scrub counter clear
  localparam int ERR_CLEAR_W = 6;

  // Interrupt causes
  localparam int IRQ_W = 7;
  localparam int IRQ_CE = 0;
  localparam int IRQ_UE = 1;
  localparam int IRQ_ACCESS = 2;
  localparam int IRQ_MALFORM = 3;
  localparam int IRQ_PROTOCOL = 4;
  localparam int IRQ_EXTENT = 5;
  localparam int IRQ_FWQ = 6;

  // Scrub settings
  typedef struct packed {
    logic        enable;
    logic [23:0] interval;
  } epm_scrub_cfg_t;

  // Latency sample for the histograms
  localparam int LAT_W = 16;
  localparam int BINS = 16;

  typedef struct packed {
    logic             valid;
    epm_host_t        host;
    logic [LAT_W-1:0] cycles;
  } epm_lat_sample_t;

  // ---- Load hint ----
  localparam logic [HINT_W-1:0] HINT_LIGHT = 2'd0;
  localparam logic [HINT_W-1:0] HINT_MODERATE = 2'd1;
  localparam logic [HINT_W-1:0] HINT_HEAVY = 2'd2;
  localparam logic [HINT_W-1:0] HINT_SEVERE = 2'd3;

endpackage
