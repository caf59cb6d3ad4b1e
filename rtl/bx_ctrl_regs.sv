// Host register front end

module bx_ctrl_regs
  import bx_pkg::*;
#(
    parameter bx_cfg_t CFG = BX_CFG_DEFAULT,
    parameter type lite_req_t = bx_lite_req_t,
    parameter type lite_rsp_t = bx_lite_rsp_t,
    parameter int unsigned INTERRUPTS = 10
) (
    input logic clk_i,
    input logic rst_ni,

    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    input  bx_time_t  timebase_i,

    output bx_settings_t settings_o,
    output bx_time_t frame_start_o,
    output bx_time_t frame_stop_o,
    output logic [15:0] frame_number_o,
    output logic [31:0] consumer_o,
    output logic [INTERRUPTS-1:0] int_enable_o,

    output logic                  arm_write_o,
    output logic                  swap_request_o,
    output logic                  arm_check_o,
    output logic                  int_clear_o,
    output logic [INTERRUPTS-1:0] int_clear_mask_o,
    input  logic                  frame_busy_i,
    input  logic                  armed_at_write_i,
    input  logic                  frame_closing_i,
    input  logic                  swap_pending_i,
    input  logic [           3:0] arm_error_i,
    input  logic [INTERRUPTS-1:0] int_status_i,

    output logic [23:2] table_address_o,
    output logic [31:0] table_wdata_o,
    output logic        table_write_o,
    output logic        table_read_o,
    output logic        table_request_o,
    input  logic        table_hit_i,
    input  logic        table_refused_i,
    input  logic        table_launch_i,
    input  logic        table_ready_i,
    input  logic        table_rsp_valid_i,
    input  logic        table_rsp_write_i,
    input  logic [31:0] table_read_data_i,

    input logic [CFG.links-1:0] stalled_i,
    input logic                 frame_open_i,
    input logic                 init_done_i,

    input bx_counter_t [     CFG.links-1:0][LINK_COUNTERS-1:0] link_counters_i,
    input bx_counter_t [STAGE_COUNTERS-1:0]                    stage_counters_i,

    input logic [31:0] producer_i
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned LINK_INDEX_W = link_bits(CFG);
  localparam int unsigned LOCAL_W = local_crystal_bits(CFG);
  localparam logic [31:0] BLOCK_ID = 32'hB0AC_0100;

  // Register offsets
  localparam logic [23:0] REG_ID = 24'h000000;
  localparam logic [23:0] REG_BUILD = 24'h000004;
  localparam logic [23:0] REG_STATUS = 24'h000008;
  localparam logic [23:0] REG_INT_STATUS = 24'h00000C;
  localparam logic [23:0] REG_INT_ENABLE = 24'h000010;
  localparam logic [23:0] REG_CONTROL = 24'h000014;
  localparam logic [23:0] REG_ARM_ERROR = 24'h000018;
  localparam logic [23:0] REG_FRAME_START_LO = 24'h000020;
  localparam logic [23:0] REG_FRAME_START_HI = 24'h000024;
  localparam logic [23:0] REG_FRAME_STOP_LO = 24'h000028;
  localparam logic [23:0] REG_FRAME_STOP_HI = 24'h00002C;
  localparam logic [23:0] REG_FRAME_NUMBER = 24'h000030;
  localparam logic [23:0] REG_TIMEBASE_LO = 24'h000038;
  localparam logic [23:0] REG_TIMEBASE_HI = 24'h00003C;
  localparam logic [23:0] REG_LINK_ENABLE = 24'h000040;
  localparam logic [23:0] REG_HORIZON = 24'h000044;
  localparam logic [23:0] REG_WATCHDOG_LIMIT = 24'h000048;
  localparam logic [23:0] REG_PROMPT_WINDOW = 24'h00004C;
  localparam logic [23:0] REG_DELAY = 24'h000050;
  localparam logic [23:0] REG_POLICY = 24'h000054;
  localparam logic [23:0] REG_TRANSAXIAL_COUNT = 24'h000058;
  localparam logic [23:0] REG_RADIAL_BINS = 24'h00005C;
  localparam logic [23:0] REG_TOF_WIDTH = 24'h000060;
  localparam logic [23:0] REG_TOF_BINS = 24'h000064;
  localparam logic [23:0] REG_HIST_BASE_P_LO = 24'h000068;
  localparam logic [23:0] REG_HIST_BASE_P_HI = 24'h00006C;
  localparam logic [23:0] REG_HIST_BASE_D_LO = 24'h000070;
  localparam logic [23:0] REG_HIST_BASE_D_HI = 24'h000074;
  localparam logic [23:0] REG_RING_BASE_LO = 24'h000078;
  localparam logic [23:0] REG_RING_BASE_HI = 24'h00007C;
  localparam logic [23:0] REG_RING_SIZE = 24'h000080;
  localparam logic [23:0] REG_RING_CONSUMER = 24'h000084;
  localparam logic [23:0] REG_RING_PRODUCER = 24'h000088;
  localparam logic [23:0] REG_PRODUCER_ADDR_LO = 24'h00008C;
  localparam logic [23:0] REG_PRODUCER_ADDR_HI = 24'h000090;
  localparam logic [23:0] REG_IDLE_TIMEOUT = 24'h000094;
  localparam logic [23:0] REG_STATS_BASE_LO = 24'h000098;
  localparam logic [23:0] REG_STATS_BASE_HI = 24'h00009C;
  localparam logic [23:0] REG_LOST_PROMPT = 24'h0000A0;
  localparam logic [23:0] REG_LOST_DELAYED = 24'h0000A4;
  localparam logic [23:0] REG_LOST_OTHER = 24'h0000A8;
  localparam logic [23:0] REG_LINK_STALLED = 24'h0000C0;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_WRITE_DECODE,
    STATE_ARM_CHECK,
    STATE_READ_DECODE,
    STATE_READ_SELECT,
    STATE_TABLE_REQUEST,
    STATE_TABLE_RESPONSE,
    STATE_WRITE_RESPONSE,
    STATE_READ_RESPONSE
  } state_e;

  typedef enum logic {
    READ_REGISTER,
    READ_LINK_COUNTER
  } read_source_e;

  state_e state_q;

  // Request capture
  logic [23:0] address_q;
  logic [31:0] wdata_q;
  logic [3:0] strobe_q;
  logic [31:0] rdata_q;
  logic error_q;

  // Register state
  bx_settings_t settings_q;
  bx_time_t frame_start_q;
  bx_time_t frame_stop_q;
  logic [15:0] frame_number_q;
  logic [INTERRUPTS-1:0] int_enable_q;
  logic [15:0] timebase_high_q;
  logic [31:0] consumer_q;

  // Counter read pipeline
  read_source_e read_source_q;
  bx_counter_t [LINK_COUNTERS-1:0] link_row_q;

  // Decode
  logic [23:0] write_address;
  logic in_registers;
  logic in_link_counters;
  logic in_stage_counters;
  logic in_module_base;
  logic in_sector_accept;
  logic [LINK_INDEX_W-1:0] counter_link;
  logic [3:0] counter_index;
  logic [4:0] stage_index;
  logic [4:0] row_index;
  logic row_present;
  logic locked;
  logic register_refused;
  logic register_write;

  // Lock a write on the frame state of its handshake cycle
  assign locked = armed_at_write_i;

  assign in_registers = (address_q[23:8] == 16'h0000);
  assign in_module_base = (address_q[23:8] == 16'h0001) && (address_q[7:2] < 6'(MAX_LINKS));
  assign in_sector_accept = (address_q[23:8] == 16'h0002) && (address_q[7:2] < 6'(MAX_LINKS));
  assign row_present = (32'(address_q[7:2]) < LINKS);
  assign in_stage_counters = (address_q[23:7] == 17'h00008);
  assign in_link_counters = (address_q[23:11] == 13'h0002) && (32'(address_q[10:6]) < LINKS);
  assign counter_link = address_q[6+LINK_INDEX_W-1:6];
  assign counter_index = address_q[5:2];
  assign stage_index = address_q[6:2];
  assign row_index = address_q[6:2];
  assign write_address = address_q;

  // Host port handshakes
  logic accept_write;
  logic accept_read;

  assign accept_write = rst_ni && (state_q == STATE_IDLE) && lite_req_i.aw_valid
      && lite_req_i.w_valid;
  assign accept_read = rst_ni && (state_q == STATE_IDLE) && lite_req_i.ar_valid
      && !(lite_req_i.aw_valid && lite_req_i.w_valid);

  always_comb begin
    lite_rsp_o = '0;
    lite_rsp_o.aw_ready = accept_write;
    lite_rsp_o.w_ready = accept_write;
    lite_rsp_o.ar_ready = accept_read;
    lite_rsp_o.b_valid = (state_q == STATE_WRITE_RESPONSE);
    lite_rsp_o.b_resp = error_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    lite_rsp_o.r_valid = (state_q == STATE_READ_RESPONSE);
    lite_rsp_o.r_resp = error_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    lite_rsp_o.r_data = error_q ? '0 : rdata_q;
  end

  // Write value checks
  function automatic logic value_bad(logic [23:0] address, logic [31:0] value,
                                     logic [12:0] transaxial_count);
    logic bad;
    bad = 1'b0;
    unique case (address)
      REG_FRAME_START_HI, REG_FRAME_STOP_HI, REG_FRAME_NUMBER: bad = (value[31:16] != '0);
      REG_HORIZON: bad = (value == '0) || (value > 32'hF_FFFF);
      REG_WATCHDOG_LIMIT: bad = (value == '0) || (value > 32'd500000);
      REG_PROMPT_WINDOW: bad = (value < 32'd62) || (value > 32'd1000);
      REG_DELAY: bad = (value < 32'd2500) || (value > 32'd125000);
      REG_POLICY: bad = (value[1:0] == 2'd3) || (value[9:8] == 2'd3);
      REG_TRANSAXIAL_COUNT: bad = (value < 32'd2) || (value > 32'd4096) || value[0];
      REG_RADIAL_BINS: bad = (value == '0) || !value[0] || (value >= {19'd0, transaxial_count});
      REG_TOF_WIDTH: bad = (value == '0) || (value > 32'd1023);
      REG_TOF_BINS: bad = (value == '0) || (value > CFG.tof_bins_max);
      REG_HIST_BASE_P_HI, REG_HIST_BASE_D_HI, REG_RING_BASE_HI, REG_PRODUCER_ADDR_HI, REG_STATS_BASE_HI:
      bad = (value[31:8] != '0);
      REG_RING_SIZE:
      bad = (value < 32'd2) || (value > 32'd4096) || ((value & (value - 32'd1)) != '0);
      REG_IDLE_TIMEOUT: bad = (value[31:24] != '0);
      default: bad = 1'b0;
    endcase
    return bad;
  endfunction

  function automatic logic register_writable(logic [23:0] address);
    logic writable;
    unique case (address)
      REG_INT_STATUS, REG_INT_ENABLE, REG_CONTROL, REG_RING_CONSUMER: writable = 1'b1;
      default: writable = 1'b0;
    endcase
    return writable;
  endfunction

  function automatic logic register_lockable(logic [23:0] address);
    logic lockable;
    unique case (address)
      REG_FRAME_START_LO, REG_FRAME_START_HI, REG_FRAME_STOP_LO, REG_FRAME_STOP_HI, REG_FRAME_NUMBER,
          REG_LINK_ENABLE, REG_HORIZON, REG_WATCHDOG_LIMIT, REG_PROMPT_WINDOW, REG_DELAY, REG_POLICY,
          REG_TRANSAXIAL_COUNT, REG_RADIAL_BINS, REG_TOF_WIDTH, REG_TOF_BINS, REG_HIST_BASE_P_LO,
          REG_HIST_BASE_P_HI, REG_HIST_BASE_D_LO, REG_HIST_BASE_D_HI, REG_RING_BASE_LO, REG_RING_BASE_HI,
          REG_RING_SIZE, REG_PRODUCER_ADDR_LO, REG_PRODUCER_ADDR_HI, REG_IDLE_TIMEOUT, REG_STATS_BASE_LO,
          REG_STATS_BASE_HI:
      lockable = 1'b1;
      default: lockable = 1'b0;
    endcase
    return lockable;
  endfunction

  // Register read mux
  logic [31:0] register_value;

  always_comb begin
    register_value = '0;
    unique case (address_q)
      REG_ID: register_value = BLOCK_ID;
      REG_BUILD: begin
        register_value[4:0]   = 5'(LINKS);
        register_value[11:8]  = 4'(LOCAL_W);
        register_value[21:16] = 6'(CFG.window_depth);
        register_value[29:24] = 6'(CFG.tof_bins_max);
      end
      REG_STATUS: begin
        register_value[0] = init_done_i;
        register_value[1] = frame_busy_i;
        register_value[2] = frame_open_i;
        register_value[3] = frame_closing_i;
        register_value[4] = swap_pending_i;
      end
      REG_INT_STATUS: register_value[INTERRUPTS-1:0] = int_status_i;
      REG_INT_ENABLE: register_value[INTERRUPTS-1:0] = int_enable_q;
      REG_ARM_ERROR: register_value[3:0] = arm_error_i;
      REG_FRAME_START_LO: register_value = frame_start_q[31:0];
      REG_FRAME_START_HI: register_value[15:0] = frame_start_q[47:32];
      REG_FRAME_STOP_LO: register_value = frame_stop_q[31:0];
      REG_FRAME_STOP_HI: register_value[15:0] = frame_stop_q[47:32];
      REG_FRAME_NUMBER: register_value[15:0] = frame_number_q;
      REG_TIMEBASE_LO: register_value = timebase_i[31:0];
      REG_TIMEBASE_HI: register_value[15:0] = timebase_high_q;
      REG_LINK_ENABLE: register_value[LINKS-1:0] = settings_q.link_enable[LINKS-1:0];
      REG_HORIZON: register_value[19:0] = settings_q.horizon;
      REG_WATCHDOG_LIMIT: register_value[19:0] = settings_q.watchdog_limit;
      REG_PROMPT_WINDOW: register_value[9:0] = settings_q.prompt_window;
      REG_DELAY: register_value[16:0] = settings_q.delay;
      REG_POLICY: begin
        register_value[1:0] = settings_q.prompt_policy;
        register_value[9:8] = settings_q.delayed_policy;
      end
      REG_TRANSAXIAL_COUNT: register_value[12:0] = settings_q.transaxial_count;
      REG_RADIAL_BINS: register_value[11:0] = settings_q.radial_bins;
      REG_TOF_WIDTH: register_value[9:0] = settings_q.tof_width;
      REG_TOF_BINS: register_value[TOF_BIN_W-1:0] = settings_q.tof_bins;
      REG_HIST_BASE_P_LO: register_value = settings_q.hist_base_prompt[31:0];
      REG_HIST_BASE_P_HI: register_value[7:0] = settings_q.hist_base_prompt[39:32];
      REG_HIST_BASE_D_LO: register_value = settings_q.hist_base_delayed[31:0];
      REG_HIST_BASE_D_HI: register_value[7:0] = settings_q.hist_base_delayed[39:32];
      REG_RING_BASE_LO: register_value = settings_q.ring_base[31:0];
      REG_RING_BASE_HI: register_value[7:0] = settings_q.ring_base[39:32];
      REG_RING_SIZE: register_value[15:0] = settings_q.ring_size;
      REG_RING_CONSUMER: register_value = consumer_q;
      REG_RING_PRODUCER: register_value = producer_i;
      REG_PRODUCER_ADDR_LO: register_value = settings_q.producer_address[31:0];
      REG_PRODUCER_ADDR_HI: register_value[7:0] = settings_q.producer_address[39:32];
      REG_IDLE_TIMEOUT: register_value[23:0] = settings_q.idle_timeout;
      REG_STATS_BASE_LO: register_value = settings_q.stats_base[31:0];
      REG_STATS_BASE_HI: register_value[7:0] = settings_q.stats_base[39:32];
      REG_LOST_PROMPT: register_value = stage_counters_i[STAGE_CNT_LOST_PROMPT];
      REG_LOST_DELAYED: register_value = stage_counters_i[STAGE_CNT_LOST_DELAYED];
      REG_LOST_OTHER: register_value = stage_counters_i[STAGE_CNT_LOST_OTHER];
      REG_LINK_STALLED: register_value[LINKS-1:0] = stalled_i;
      default: register_value = '0;
    endcase
  end

  function automatic logic register_readable(logic [23:0] address);
    logic readable;
    unique case (address)
      REG_ID, REG_BUILD, REG_STATUS, REG_INT_STATUS, REG_INT_ENABLE, REG_CONTROL, REG_ARM_ERROR,
          REG_FRAME_START_LO, REG_FRAME_START_HI, REG_FRAME_STOP_LO, REG_FRAME_STOP_HI, REG_FRAME_NUMBER,
          REG_TIMEBASE_LO, REG_TIMEBASE_HI, REG_LINK_ENABLE, REG_HORIZON, REG_WATCHDOG_LIMIT,
          REG_PROMPT_WINDOW, REG_DELAY, REG_POLICY, REG_TRANSAXIAL_COUNT, REG_RADIAL_BINS, REG_TOF_WIDTH,
          REG_TOF_BINS, REG_HIST_BASE_P_LO, REG_HIST_BASE_P_HI, REG_HIST_BASE_D_LO, REG_HIST_BASE_D_HI,
          REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_CONSUMER, REG_RING_PRODUCER,
          REG_PRODUCER_ADDR_LO, REG_PRODUCER_ADDR_HI, REG_IDLE_TIMEOUT, REG_STATS_BASE_LO, REG_STATS_BASE_HI,
          REG_LOST_PROMPT, REG_LOST_DELAYED, REG_LOST_OTHER, REG_LINK_STALLED:
      readable = 1'b1;
      default: readable = 1'b0;
    endcase
    return readable;
  endfunction

  // Accept every pair of different sectors after reset
  function automatic logic [MAX_LINKS-1:0][MAX_LINKS-1:0] accept_reset();
    logic [MAX_LINKS-1:0][MAX_LINKS-1:0] rows;
    rows = '0;
    for (int row = 0; row < LINKS; row++) begin
      for (int column = row + 1; column < LINKS; column++) begin
        rows[row][column] = 1'b1;
      end
    end
    return rows;
  endfunction

  function automatic logic [MAX_LINKS-1:0] link_mask();
    logic [MAX_LINKS-1:0] mask;
    mask = '0;
    for (int link = 0; link < LINKS; link++) begin
      mask[link] = 1'b1;
    end
    return mask;
  endfunction

  // Signal the frame control and the table ports
  // Refuse an unknown, read-only, locked or out-of-range register write
  assign register_refused = !register_readable(
      write_address
  ) || (!register_writable(
      write_address
  ) && !register_lockable(
      write_address
  )) || (register_lockable(
      write_address
  ) && locked) || value_bad(
      write_address, wdata_q, settings_q.transaxial_count
  );
  assign register_write = (state_q == STATE_WRITE_DECODE) && (strobe_q == 4'hF) && in_registers
      && !register_refused;
  assign arm_write_o = register_write && (write_address == REG_CONTROL) && wdata_q[0];
  assign swap_request_o = wdata_q[1];
  assign arm_check_o = (state_q == STATE_ARM_CHECK);
  assign int_clear_o = register_write && (write_address == REG_INT_STATUS);
  assign int_clear_mask_o = wdata_q[INTERRUPTS-1:0];

  assign table_address_o = address_q[23:2];
  assign table_wdata_o = wdata_q;
  assign table_write_o = (state_q == STATE_WRITE_DECODE) && (strobe_q == 4'hF);
  assign table_read_o = (state_q == STATE_READ_DECODE);
  assign table_request_o = (state_q == STATE_TABLE_REQUEST);

  // Main sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STATE_IDLE;
      address_q <= '0;
      wdata_q <= '0;
      strobe_q <= '0;
      rdata_q <= '0;
      error_q <= 1'b0;
      settings_q <= '0;
      settings_q.link_enable <= link_mask();
      settings_q.horizon <= 20'd10240;
      settings_q.watchdog_limit <= 20'd250000;
      settings_q.prompt_window <= 10'd500;
      settings_q.delay <= 17'd12500;
      settings_q.prompt_policy <= POLICY_TAKE_ALL;
      settings_q.delayed_policy <= POLICY_TAKE_ALL;
      settings_q.sector_accept <= accept_reset();
      settings_q.transaxial_count <= 13'd1024;
      settings_q.radial_bins <= 12'd511;
      settings_q.tof_width <= 10'd40;
      settings_q.tof_bins <= TOF_BIN_W'(13);
      settings_q.ring_size <= 16'd2;
      frame_start_q <= '0;
      frame_stop_q <= '0;
      frame_number_q <= '0;
      int_enable_q <= '0;
      timebase_high_q <= '0;
      consumer_q <= '0;
      read_source_q <= READ_REGISTER;
      link_row_q <= '0;
    end else begin
      unique case (state_q)
        STATE_IDLE: begin
          error_q <= 1'b0;
          if (accept_write) begin
            address_q <= lite_req_i.aw.addr[23:0];
            wdata_q   <= lite_req_i.w.data;
            strobe_q  <= lite_req_i.w.strb;
            state_q   <= STATE_WRITE_DECODE;
          end else if (accept_read) begin
            address_q <= lite_req_i.ar.addr[23:0];
            state_q   <= STATE_READ_DECODE;
          end
        end

        STATE_WRITE_DECODE: begin
          state_q <= STATE_WRITE_RESPONSE;
          if (strobe_q != 4'hF) begin
            error_q <= 1'b1;
          end else if (in_registers) begin
            if (register_refused) begin
              error_q <= 1'b1;
            end else begin
              unique case (write_address)
                // The frame control clears the interrupt status
                REG_INT_STATUS: ;
                REG_INT_ENABLE: int_enable_q <= wdata_q[INTERRUPTS-1:0];
                REG_CONTROL: begin
                  if (wdata_q[0]) begin
                    state_q <= STATE_ARM_CHECK;
                  end
                end
                REG_FRAME_START_LO: frame_start_q[31:0] <= wdata_q;
                REG_FRAME_START_HI: frame_start_q[47:32] <= wdata_q[15:0];
                REG_FRAME_STOP_LO: frame_stop_q[31:0] <= wdata_q;
                REG_FRAME_STOP_HI: frame_stop_q[47:32] <= wdata_q[15:0];
                REG_FRAME_NUMBER: frame_number_q <= wdata_q[15:0];
                REG_LINK_ENABLE: settings_q.link_enable <= wdata_q[MAX_LINKS-1:0] & link_mask();
                REG_HORIZON: settings_q.horizon <= wdata_q[19:0];
                REG_WATCHDOG_LIMIT: settings_q.watchdog_limit <= wdata_q[19:0];
                REG_PROMPT_WINDOW: settings_q.prompt_window <= wdata_q[9:0];
                REG_DELAY: settings_q.delay <= wdata_q[16:0];
                REG_POLICY: begin
                  settings_q.prompt_policy  <= bx_policy_e'(wdata_q[1:0]);
                  settings_q.delayed_policy <= bx_policy_e'(wdata_q[9:8]);
                end
                REG_TRANSAXIAL_COUNT: settings_q.transaxial_count <= wdata_q[12:0];
                REG_RADIAL_BINS: settings_q.radial_bins <= wdata_q[11:0];
                REG_TOF_WIDTH: settings_q.tof_width <= wdata_q[9:0];
                REG_TOF_BINS: settings_q.tof_bins <= wdata_q[TOF_BIN_W-1:0];
                REG_HIST_BASE_P_LO: settings_q.hist_base_prompt[31:0] <= {wdata_q[31:5], 5'd0};
                REG_HIST_BASE_P_HI: settings_q.hist_base_prompt[39:32] <= wdata_q[7:0];
                REG_HIST_BASE_D_LO: settings_q.hist_base_delayed[31:0] <= {wdata_q[31:5], 5'd0};
                REG_HIST_BASE_D_HI: settings_q.hist_base_delayed[39:32] <= wdata_q[7:0];
                REG_RING_BASE_LO: settings_q.ring_base[31:0] <= {wdata_q[31:5], 5'd0};
                REG_RING_BASE_HI: settings_q.ring_base[39:32] <= wdata_q[7:0];
                REG_RING_SIZE: settings_q.ring_size <= wdata_q[15:0];
                REG_RING_CONSUMER: consumer_q <= wdata_q;
                REG_PRODUCER_ADDR_LO: settings_q.producer_address[31:0] <= {wdata_q[31:2], 2'd0};
                REG_PRODUCER_ADDR_HI: settings_q.producer_address[39:32] <= wdata_q[7:0];
                REG_IDLE_TIMEOUT: settings_q.idle_timeout <= wdata_q[23:0];
                REG_STATS_BASE_LO: settings_q.stats_base[31:0] <= {wdata_q[31:5], 5'd0};
                REG_STATS_BASE_HI: settings_q.stats_base[39:32] <= wdata_q[7:0];
                default: error_q <= 1'b1;
              endcase
            end
          end else if (in_module_base) begin
            if (locked || (wdata_q > 32'd4095)) begin
              error_q <= 1'b1;
            end else if (row_present) begin
              settings_q.module_base[row_index] <= wdata_q[11:0];
            end
          end else if (in_sector_accept) begin
            if (locked) begin
              error_q <= 1'b1;
            end else if (row_present) begin
              settings_q.sector_accept[row_index] <= wdata_q[MAX_LINKS-1:0] & link_mask();
            end
          end else if (table_hit_i) begin
            if (table_refused_i) begin
              error_q <= 1'b1;
            end else if (table_launch_i) begin
              state_q <= STATE_TABLE_REQUEST;
            end
          end else begin
            error_q <= 1'b1;
          end
        end

        STATE_ARM_CHECK: begin
          state_q <= STATE_WRITE_RESPONSE;
        end

        STATE_READ_DECODE: begin
          state_q <= STATE_READ_SELECT;
          read_source_q <= READ_REGISTER;
          link_row_q <= link_counters_i[counter_link];
          if (in_registers && register_readable(address_q) && (address_q != REG_CONTROL)) begin
            rdata_q <= register_value;
            if (address_q == REG_TIMEBASE_LO) begin
              timebase_high_q <= timebase_i[47:32];
            end
          end else if (in_registers && (address_q == REG_CONTROL)) begin
            rdata_q <= '0;
          end else if (in_module_base) begin
            rdata_q <= {20'd0, settings_q.module_base[row_index]};
          end else if (in_sector_accept) begin
            rdata_q <= 32'(settings_q.sector_accept[row_index]);
          end else if (in_stage_counters) begin
            rdata_q <= stage_counters_i[stage_index];
          end else if (in_link_counters) begin
            read_source_q <= READ_LINK_COUNTER;
          end else if (table_hit_i) begin
            state_q <= STATE_TABLE_REQUEST;
          end else begin
            error_q <= 1'b1;
          end
        end

        STATE_READ_SELECT: begin
          if (read_source_q == READ_LINK_COUNTER) begin
            rdata_q <= link_row_q[counter_index];
          end
          state_q <= STATE_READ_RESPONSE;
        end

        STATE_TABLE_REQUEST: begin
          if (table_ready_i) begin
            state_q <= STATE_TABLE_RESPONSE;
          end
        end

        STATE_TABLE_RESPONSE: begin
          if (table_rsp_valid_i) begin
            if (table_rsp_write_i) begin
              state_q <= STATE_WRITE_RESPONSE;
            end else begin
              rdata_q <= table_read_data_i;
              state_q <= STATE_READ_RESPONSE;
            end
          end
        end

        STATE_WRITE_RESPONSE: begin
          if (lite_req_i.b_ready) begin
            state_q <= STATE_IDLE;
          end
        end

        STATE_READ_RESPONSE: begin
          if (lite_req_i.r_ready) begin
            state_q <= STATE_IDLE;
          end
        end

        default: state_q <= STATE_IDLE;
      endcase
    end
  end

  assign settings_o = settings_q;
  assign frame_start_o = frame_start_q;
  assign frame_stop_o = frame_stop_q;
  assign frame_number_o = frame_number_q;
  assign consumer_o = consumer_q;
  assign int_enable_o = int_enable_q;

`ifndef SYNTHESIS
  // Host port protocol
  WriteResponseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lite_rsp_o.b_valid && !lite_req_i.b_ready |=> lite_rsp_o.b_valid);
  ReadResponseHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lite_rsp_o.r_valid && !lite_req_i.r_ready |=> lite_rsp_o.r_valid
                   && $stable(
      lite_rsp_o.r_data
  ));
  OneResponse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(lite_rsp_o.b_valid && lite_rsp_o.r_valid));
  DecodeAfterHandshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == STATE_WRITE_DECODE) |-> $past(
      accept_write
  ));
  ArmCheckAfterHandshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_check_o |-> $past(accept_write, 2));
  AcceptWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (lite_rsp_o.aw_ready || lite_rsp_o.ar_ready) |-> (state_q == STATE_IDLE));

  // Configuration holds while a frame is busy
  ConfigurationLocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_busy_i && $past(
      frame_busy_i
  ) |-> $stable(
      frame_start_q
  ) && $stable(
      frame_stop_q
  ) && $stable(
      frame_number_q
  ) && $stable(
      settings_q
  ));

  // Cover points
  CoverWriteSlverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lite_rsp_o.b_valid && (lite_rsp_o.b_resp == AXI_RESP_SLVERR));
  CoverReadSlverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lite_rsp_o.r_valid && (lite_rsp_o.r_resp == AXI_RESP_SLVERR));
  CoverLockedWrite :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == STATE_WRITE_DECODE) && locked);
`endif

endmodule
