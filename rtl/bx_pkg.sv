// Borax-CP shared definitions

package bx_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned links;
    int unsigned crystals_per_link;
    int unsigned window_depth;
    int unsigned tof_bins_max;
    int unsigned delay_depth;
    int unsigned hist_sets;
    int unsigned hist_ways;
    int unsigned hist_mshrs;
    int unsigned hist_pending_depth;
    int unsigned hist_write_depth;
  } bx_cfg_t;

  localparam bx_cfg_t BX_CFG_DEFAULT = '{
      links: 24,
      crystals_per_link: 8192,
      window_depth: 32,
      tof_bins_max: 41,
      delay_depth: 1024,
      hist_sets: 16,
      hist_ways: 4,
      hist_mshrs: 32,
      hist_pending_depth: 32,
      hist_write_depth: 4
  };

  localparam bx_cfg_t BX_CFG_SMALL = '{
      links: 4,
      crystals_per_link: 8192,
      window_depth: 32,
      tof_bins_max: 41,
      delay_depth: 1024,
      hist_sets: 16,
      hist_ways: 4,
      hist_mshrs: 32,
      hist_pending_depth: 32,
      hist_write_depth: 4
  };

  localparam bx_cfg_t BX_CFG_SHALLOW = '{
      links: 4,
      crystals_per_link: 8192,
      window_depth: 4,
      tof_bins_max: 41,
      delay_depth: 128,
      hist_sets: 4,
      hist_ways: 4,
      hist_mshrs: 8,
      hist_pending_depth: 8,
      hist_write_depth: 4
  };

  // Build limits
  localparam int unsigned MAX_LINKS = 24;
  localparam int unsigned MAX_CRYSTALS_PER_LINK = 8192;
  localparam int unsigned MAX_WINDOW_DEPTH = 32;
  localparam int unsigned MAX_TOF_BINS = 41;

  // Derived widths
  function automatic int unsigned link_bits(bx_cfg_t cfg);
    return (cfg.links > 1) ? $clog2(cfg.links) : 1;
  endfunction

  function automatic int unsigned local_crystal_bits(bx_cfg_t cfg);
    return $clog2(cfg.crystals_per_link);
  endfunction

  function automatic int unsigned window_bits(bx_cfg_t cfg);
    return $clog2(cfg.window_depth);
  endfunction

  function automatic int unsigned tof_bin_bits(bx_cfg_t cfg);
    return $clog2(cfg.tof_bins_max);
  endfunction

  function automatic int unsigned delay_bits(bx_cfg_t cfg);
    return $clog2(cfg.delay_depth);
  endfunction

  // Field widths
  localparam int unsigned TIME_W = 48;
  localparam int unsigned STAMP_W = 36;
  localparam int unsigned EPOCH_W = TIME_W - STAMP_W;
  localparam int unsigned CRYSTAL_W = 18;
  localparam int unsigned ENERGY_W = 10;
  localparam int unsigned LINK_W = 5;
  localparam int unsigned TOF_W = 16;
  localparam int unsigned TOF_BIN_W = 6;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned ADDR_W = 40;

  typedef logic [TIME_W-1:0] bx_time_t;
  typedef logic [STAMP_W-1:0] bx_stamp_t;
  typedef logic [CRYSTAL_W-1:0] bx_crystal_t;
  typedef logic [ENERGY_W-1:0] bx_energy_t;
  typedef logic [LINK_W-1:0] bx_link_t;
  typedef logic [COUNTER_W-1:0] bx_counter_t;
  typedef logic [ADDR_W-1:0] bx_addr_t;

  // Modular time order
  function automatic logic time_before(bx_time_t a, bx_time_t b);
    bx_time_t diff;
    diff = b - a;
    return (diff != '0) && !diff[TIME_W-1];
  endfunction

  // Eras: the wraps of the time base past 2^48 since the last reset cycle, kept beside a time from its time check to
  // the reorder buffer, so that a time with its era (a long time) orders exactly across any hold shorter than 2^63 LSB
  localparam int unsigned ERA_W = 16;
  localparam int unsigned LONG_W = TIME_W + ERA_W;

  typedef logic [ERA_W-1:0] bx_era_t;
  typedef logic [LONG_W-1:0] bx_long_t;

  // Serial order of long times
  function automatic logic long_before(bx_long_t a, bx_long_t b);
    bx_long_t diff;
    diff = b - a;
    return (diff != '0) && !diff[LONG_W-1];
  endfunction

  // Era of a time t that lies less than 2^47 LSB from a reference time with era ref_era
  function automatic bx_era_t era_near(bx_time_t t, bx_time_t reference, bx_era_t ref_era);
    bx_time_t diff;
    diff = t - reference;
    if (!diff[TIME_W-1] && (t < reference)) begin
      return ref_era + ERA_W'(1);
    end else if (diff[TIME_W-1] && (t > reference)) begin
      return ref_era - ERA_W'(1);
    end
    return ref_era;
  endfunction

  // Link packet format
  localparam logic [15:0] LINK_SYNC = 16'hB0C5;
  localparam int unsigned LINK_MAX_PAYLOAD = 30;

  typedef enum logic [7:0] {
    PKT_SINGLES = 8'h01,
    PKT_EPOCH = 8'h02,
    PKT_HEARTBEAT = 8'h03
  } bx_packet_type_e;

  typedef struct packed {
    logic [15:0] sync;
    logic [7:0]  packet_type;
    logic [15:0] sequence_number;
    logic [15:0] reserved;
    logic [7:0]  count;
  } bx_link_header_t;

  typedef struct packed {
    bx_crystal_t crystal;
    bx_energy_t  energy;
    bx_stamp_t   stamp;
  } bx_link_single_t;

  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] crc;
  } bx_link_trailer_t;

  // Item kinds shared by the single and pair streams
  typedef enum logic [1:0] {
    ITEM_SINGLE = 2'd0,
    ITEM_MARKER = 2'd1,
    ITEM_OPEN   = 2'd2,
    ITEM_CLOSE  = 2'd3
  } bx_item_kind_e;

  typedef struct packed {
    bx_time_t timestamp;
    bx_link_t link;
    bx_crystal_t crystal;
    bx_energy_t energy;
  } bx_single_t;

  // Lane and single streams: a marker carries a heartbeat or floor time in single.time
  typedef struct packed {
    bx_item_kind_e kind;
    bx_single_t single;
  } bx_single_item_t;

  typedef enum logic {
    CLASS_PROMPT  = 1'b0,
    CLASS_DELAYED = 1'b1
  } bx_class_e;

  // Pair stream: first is the opener or delayed copy, a marker carries its floor in event_time
  typedef struct packed {
    bx_item_kind_e kind;
    bx_class_e pair_class;
    bx_time_t event_time;
    bx_single_t first;
    bx_single_t second;
  } bx_pair_item_t;

  // Bin stream
  typedef struct packed {
    logic close;
    bx_class_e bin_class;
    bx_addr_t address;
  } bx_bin_item_t;

  // Record stream
  typedef struct packed {
    bx_item_kind_e kind;
    bx_class_e pair_class;
    bx_time_t event_time;
    bx_crystal_t crystal_a;
    bx_crystal_t crystal_b;
    bx_energy_t energy_a;
    bx_energy_t energy_b;
    logic signed [TOF_W-1:0] tof;
    logic [TOF_BIN_W-1:0] tof_bin;
  } bx_record_item_t;

  // List-mode record types
  typedef enum logic [3:0] {
    RECORD_EVENT = 4'h1,
    RECORD_TIME_TAG = 4'h2,
    RECORD_GATE_TAG = 4'h3,
    RECORD_LOSS = 4'h4,
    RECORD_FRAME_OPEN = 4'h5,
    RECORD_FRAME_CLOSE = 4'h6,
    RECORD_GATE_STATE = 4'h7
  } bx_record_type_e;

  // Multiples policies
  typedef enum logic [1:0] {
    POLICY_DISCARD  = 2'd0,
    POLICY_TAKE_ALL = 2'd1,
    POLICY_HIGHEST  = 2'd2
  } bx_policy_e;

  // Calibration table entry
  typedef struct packed {
    logic [9:0] reserved;
    bx_energy_t window_high;
    bx_energy_t window_low;
    logic signed [10:0] energy_offset;
    logic [11:0] energy_gain;
    logic signed [10:0] time_offset;
  } bx_calib_entry_t;

  localparam int unsigned GAIN_FRACTION_BITS = 10;

  // Crystal map entry
  typedef struct packed {
    logic [6:0] ring;
    logic [8:0] transaxial;
  } bx_crystal_map_t;

  // Ring-difference table entry
  typedef struct packed {
    logic valid;
    logic [12:0] reserved;
    logic signed [17:0] plane_offset;
  } bx_ring_diff_t;

  // Per-link counters
  typedef enum logic [3:0] {
    LINK_CNT_PACKETS = 4'd0,
    LINK_CNT_SINGLES = 4'd1,
    LINK_CNT_CRC_ERRORS = 4'd2,
    LINK_CNT_FRAMING_ERRORS = 4'd3,
    LINK_CNT_SEQUENCE_GAPS = 4'd4,
    LINK_CNT_LOST_PACKETS = 4'd5,
    LINK_CNT_LOST_SINGLES = 4'd6,
    LINK_CNT_RANGE_ERRORS = 4'd7,
    LINK_CNT_TIME_ERRORS = 4'd8,
    LINK_CNT_WATCHDOG = 4'd9,
    LINK_CNT_TREADY_LOW = 4'd10,
    LINK_CNT_ENERGY_REJECTS = 4'd11,
    LINK_CNT_CALIB_LATE = 4'd12,
    LINK_CNT_LATE_SINGLES = 4'd13,
    LINK_CNT_OVERFLOWS = 4'd14,
    LINK_CNT_RELEASED = 4'd15
  } bx_link_counter_e;

  localparam int unsigned LINK_COUNTERS = 16;
  localparam int unsigned LINK_RX_COUNTERS = 11;
  localparam int unsigned CALIB_COUNTERS = 2;
  localparam int unsigned REORDER_COUNTERS = 3;

  // Per-stage counters
  typedef enum logic [4:0] {
    STAGE_CNT_BEFORE_START = 5'd0,
    STAGE_CNT_AFTER_STOP = 5'd1,
    STAGE_CNT_BETWEEN_FRAMES = 5'd2,
    STAGE_CNT_MERGED = 5'd3,
    STAGE_CNT_PROMPT_GROUPS = 5'd4,
    STAGE_CNT_PROMPT_PAIRS = 5'd5,
    STAGE_CNT_PROMPT_MULTIPLES = 5'd6,
    STAGE_CNT_PROMPT_REJECTS = 5'd7,
    STAGE_CNT_PROMPT_OVERFLOWS = 5'd8,
    STAGE_CNT_DELAYED_GROUPS = 5'd9,
    STAGE_CNT_DELAYED_PAIRS = 5'd10,
    STAGE_CNT_DELAYED_MULTIPLES = 5'd11,
    STAGE_CNT_DELAYED_REJECTS = 5'd12,
    STAGE_CNT_DELAYED_OVERFLOWS = 5'd13,
    STAGE_CNT_DELAY_LINE_DROPS = 5'd14,
    STAGE_CNT_RING_DROPS = 5'd15,
    STAGE_CNT_RADIAL_DROPS = 5'd16,
    STAGE_CNT_SATURATED_PROMPT = 5'd17,
    STAGE_CNT_SATURATED_DELAYED = 5'd18,
    STAGE_CNT_HIST_ERRORS = 5'd19,
    STAGE_CNT_RECORDS_PROMPT = 5'd20,
    STAGE_CNT_RECORDS_DELAYED = 5'd21,
    STAGE_CNT_LOST_PROMPT = 5'd22,
    STAGE_CNT_LOST_DELAYED = 5'd23,
    STAGE_CNT_LOST_OTHER = 5'd24,
    STAGE_CNT_LMODE_ERRORS = 5'd25
  } bx_stage_counter_e;

  localparam int unsigned STAGE_COUNTERS = 32;

  // Run-time settings from bx_ctrl
  typedef struct packed {
    logic [MAX_LINKS-1:0] link_enable;
    logic [19:0] horizon;
    logic [19:0] watchdog_limit;
    logic [9:0] prompt_window;
    logic [16:0] delay;
    bx_policy_e prompt_policy;
    bx_policy_e delayed_policy;
    logic [MAX_LINKS-1:0][MAX_LINKS-1:0] sector_accept;
    logic [12:0] transaxial_count;
    logic [11:0] radial_bins;
    logic [MAX_LINKS-1:0][11:0] module_base;
    logic [9:0] tof_width;
    logic [TOF_BIN_W-1:0] tof_bins;
    bx_addr_t hist_base_prompt;
    bx_addr_t hist_base_delayed;
    bx_addr_t ring_base;
    logic [15:0] ring_size;
    bx_addr_t producer_address;
    logic [23:0] idle_timeout;
    bx_addr_t stats_base;
  } bx_settings_t;

  // Frame and bank-swap control from bx_ctrl
  typedef struct packed {
    logic frame_armed;
    bx_time_t frame_start;
    bx_time_t frame_stop;
    logic [15:0] frame_number;
    logic swap_armed;
    bx_time_t swap_time;
    bx_era_t start_era;
  } bx_frame_ctl_t;

  // Table port: valid/ready request, acknowledged once the table holds a write
  typedef struct packed {
    logic write;
    logic [15:0] address;
    logic [63:0] data;
  } bx_table_req_t;

  typedef struct packed {logic [63:0] data;} bx_table_rsp_t;

  // AXI4 memory masters
  localparam int unsigned AXI_ADDR_W = ADDR_W;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 5;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } bx_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } bx_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } bx_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } bx_axi_r_t;

  typedef struct packed {
    bx_axi_ax_t aw;
    logic aw_valid;
    bx_axi_w_t w;
    logic w_valid;
    logic b_ready;
    bx_axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } bx_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    bx_axi_b_t b;
    logic b_valid;
    logic ar_ready;
    bx_axi_r_t r;
    logic r_valid;
  } bx_axi_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  // AXI4-Lite host port
  typedef struct packed {
    logic [31:0] addr;
    logic [2:0]  prot;
  } bx_lite_ax_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  strb;
  } bx_lite_w_t;

  typedef struct packed {
    bx_lite_ax_t aw;
    logic aw_valid;
    bx_lite_w_t w;
    logic w_valid;
    logic b_ready;
    bx_lite_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } bx_lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [31:0] r_data;
    logic [1:0] r_resp;
    logic r_valid;
  } bx_lite_rsp_t;

  // AXI4-Stream link
  typedef struct packed {
    logic [63:0] tdata;
    logic tlast;
    logic tvalid;
  } bx_link_req_t;

  typedef struct packed {logic tready;} bx_link_rsp_t;

endpackage
