// List-mode record and command types

package bx_lmode_pkg;

  import bx_pkg::*;

  localparam int unsigned RECORD_W = 128;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - 5;
  localparam int unsigned BUFFER_BEAT_W = 19;
  localparam int unsigned BUFFER_RECORD_W = BUFFER_BEAT_W + 1;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned QUEUE_BEATS = 32;
  localparam logic [TIME_W-1:0] TAG_PERIOD = 48'd125_000_000;

  typedef logic [RECORD_W-1:0] bx_record_t;
  typedef logic [BEAT_ADDR_W-1:0] bx_beat_addr_t;

  // Record classes for counting and loss
  typedef enum logic [1:0] {
    RECORD_CLASS_PROMPT  = 2'd0,
    RECORD_CLASS_DELAYED = 2'd1,
    RECORD_CLASS_OTHER   = 2'd2,
    RECORD_CLASS_CLOSE   = 2'd3
  } bx_record_class_e;

  // Record layouts
  typedef struct packed {
    bx_record_type_e record_type;
    logic reserved;
    bx_class_e pair_class;
    logic [5:0] tof_bin;
    logic [11:0] tof;
    bx_energy_t energy_b;
    bx_energy_t energy_a;
    bx_crystal_t crystal_b;
    bx_crystal_t crystal_a;
    bx_time_t event_time;
  } bx_event_record_t;

  typedef struct packed {
    bx_record_type_e record_type;
    logic [27:0] reserved;
    logic [31:0] tag_index;
    logic [15:0] frame_number;
    bx_time_t tag_time;
  } bx_time_tag_record_t;

  typedef struct packed {
    bx_record_type_e record_type;
    logic [67:0] reserved;
    logic [3:0] changed;
    logic [3:0] levels;
    bx_time_t stamp;
  } bx_gate_tag_record_t;

  typedef struct packed {
    bx_record_type_e record_type;
    logic [11:0] reserved;
    logic [15:0] frame_number;
    logic [31:0] lost_other;
    logic [31:0] lost_delayed;
    logic [31:0] lost_prompt;
  } bx_loss_record_t;

  typedef struct packed {
    bx_record_type_e record_type;
    logic [11:0] reserved;
    bx_time_t frame_stop;
    logic [15:0] frame_number;
    bx_time_t frame_start;
  } bx_open_record_t;

  typedef struct packed {
    bx_record_type_e record_type;
    logic [11:0] reserved;
    logic [23:0] lost_delayed;
    logic [23:0] lost_prompt;
    logic [15:0] frame_number;
    bx_time_t frame_stop;
  } bx_close_record_t;

  typedef struct packed {
    bx_record_type_e record_type;
    logic [71:0] reserved;
    logic [3:0] levels;
    bx_time_t state_time;
  } bx_gate_state_record_t;

  // Gate edge as stamped, with the era of its stamp
  typedef struct packed {
    bx_era_t    era;
    bx_time_t   stamp;
    logic [3:0] levels;
    logic [3:0] changed;
  } bx_gate_edge_t;

  // Fetched descriptor
  typedef struct packed {
    bx_beat_addr_t address;
    logic [BUFFER_BEAT_W-1:0] beats;
  } bx_descriptor_t;

  // Descriptor status word
  typedef struct packed {
    logic done;
    logic [3:0] reserved;
    logic loss_first;
    logic idle;
    logic frame_end;
    logic [23:0] bytes_written;
  } bx_buffer_status_t;

  // Burst command from placement to the write engine
  typedef struct packed {
    logic has_data;
    bx_beat_addr_t address;
    logic [3:0] len;
    logic buffer_end;
    logic [31:0] index;
    bx_buffer_status_t status;
  } bx_burst_cmd_t;

endpackage
