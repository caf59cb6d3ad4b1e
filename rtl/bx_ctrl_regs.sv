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

  localparam int unsigned Links = CFG.links;
  localparam int unsigned LinkW = link_bits(CFG);
  localparam int unsigned CrystalW = local_crystal_bits(CFG);
  localparam logic [31:0] BlockId = 32'hB0AC_0100;

  // Register offsets
  localparam logic [23:0] RegId = 24'h000000;
  localparam logic [23:0] RegBuild = 24'h000004;
  localparam logic [23:0] RegStatus = 24'h000008;
  localparam logic [23:0] RegIntStatus = 24'h00000C;
  localparam logic [23:0] RegIntEnable = 24'h000010;
  localparam logic [23:0] RegControl = 24'h000014;
  localparam logic [23:0] RegArmError = 24'h000018;
  localparam logic [23:0] RegFrameStartLo = 24'h000020;
  localparam logic [23:0] RegFrameStartHi = 24'h000024;
  localparam logic [23:0] RegFrameStopLo = 24'h000028;
  localparam logic [23:0] RegFrameStopHi = 24'h00002C;
  localparam logic [23:0] RegFrameNumber = 24'h000030;
  localparam logic [23:0] RegTimebaseLo = 24'h000038;
  localparam logic [23:0] RegTimebaseHi = 24'h00003C;
  localparam logic [23:0] RegLinkEnable = 24'h000040;
  localparam logic [23:0] RegHorizon = 24'h000044;
  localparam logic [23:0] RegWatchdogLimit = 24'h000048;
  localparam logic [23:0] RegPromptWindow = 24'h00004C;
  localparam logic [23:0] RegDelay = 24'h000050;
  localparam logic [23:0] RegPolicy = 24'h000054;
  localparam logic [23:0] RegTransaxialCount = 24'h000058;
  localparam logic [23:0] RegRadialBins = 24'h00005C;
  localparam logic [23:0] RegTofWidth = 24'h000060;
  localparam logic [23:0] RegTofBins = 24'h000064;
  localparam logic [23:0] RegHistBasePLo = 24'h000068;
  localparam logic [23:0] RegHistBasePHi = 24'h00006C;
  localparam logic [23:0] RegHistBaseDLo = 24'h000070;
  localparam logic [23:0] RegHistBaseDHi = 24'h000074;
  localparam logic [23:0] RegRingBaseLo = 24'h000078;
  localparam logic [23:0] RegRingBaseHi = 24'h00007C;
  localparam logic [23:0] RegRingSize = 24'h000080;
  localparam logic [23:0] RegRingConsumer = 24'h000084;
  localparam logic [23:0] RegRingProducer = 24'h000088;
  localparam logic [23:0] RegProducerAddrLo = 24'h00008C;
  localparam logic [23:0] RegProducerAddrHi = 24'h000090;
  localparam logic [23:0] RegIdleTimeout = 24'h000094;
  localparam logic [23:0] RegStatsBaseLo = 24'h000098;
  localparam logic [23:0] RegStatsBaseHi = 24'h00009C;
  localparam logic [23:0] RegLostPrompt = 24'h0000A0;
  localparam logic [23:0] RegLostDelayed = 24'h0000A4;
  localparam logic [23:0] RegLostOther = 24'h0000A8;
  localparam logic [23:0] RegLinkStalled = 24'h0000C0;

  typedef enum logic [3:0] {
    StateIdle,
    StateWriteDecode,
    StateArmCheck,
    StateReadDecode,
    StateReadSelect,
    StateTableRequest,
    StateTableResponse,
    StateWriteResponse,
    StateReadResponse
  } state_e;

  typedef enum logic {
    ReadRegister,
    ReadLinkCounter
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
  logic [LinkW-1:0] counter_link;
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
  assign row_present = (32'(address_q[7:2]) < Links);
  assign in_stage_counters = (address_q[23:7] == 17'h00008);
  assign in_link_counters = (address_q[23:11] == 13'h0002) && (32'(address_q[10:6]) < Links);
  assign counter_link = address_q[6+LinkW-1:6];
  assign counter_index = address_q[5:2];
  assign stage_index = address_q[6:2];
  assign row_index = address_q[6:2];
  assign write_address = address_q;

  // Host port handshakes
  logic accept_write;
  logic accept_read;

  assign accept_write = rst_ni && (state_q == StateIdle) && lite_req_i.aw_valid
      && lite_req_i.w_valid;
  assign accept_read = rst_ni && (state_q == StateIdle) && lite_req_i.ar_valid
      && !(lite_req_i.aw_valid && lite_req_i.w_valid);

  always_comb begin
    lite_rsp_o = '0;
    lite_rsp_o.aw_ready = accept_write;
    lite_rsp_o.w_ready = accept_write;
    lite_rsp_o.ar_ready = accept_read;
    lite_rsp_o.b_valid = (state_q == StateWriteResponse);
    lite_rsp_o.b_resp = error_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    lite_rsp_o.r_valid = (state_q == StateReadResponse);
    lite_rsp_o.r_resp = error_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    lite_rsp_o.r_data = error_q ? '0 : rdata_q;
  end

  // Write value checks
  function automatic logic value_bad(logic [23:0] address, logic [31:0] value,
                                     logic [12:0] transaxial_count);
    logic bad;
    bad = 1'b0;
    unique case (address)
      RegFrameStartHi, RegFrameStopHi, RegFrameNumber: bad = (value[31:16] != '0);
      RegHorizon: bad = (value == '0) || (value > 32'hF_FFFF);
      RegWatchdogLimit: bad = (value == '0) || (value > 32'd500000);
      RegPromptWindow: bad = (value < 32'd62) || (value > 32'd1000);
      RegDelay: bad = (value < 32'd2500) || (value > 32'd125000);
      RegPolicy: bad = (value[1:0] == 2'd3) || (value[9:8] == 2'd3);
      RegTransaxialCount: bad = (value < 32'd2) || (value > 32'd4096) || value[0];
      RegRadialBins: bad = (value == '0) || !value[0] || (value >= {19'd0, transaxial_count});
      RegTofWidth: bad = (value == '0) || (value > 32'd1023);
      RegTofBins: bad = (value == '0) || (value > CFG.tof_bins_max);
      RegHistBasePHi, RegHistBaseDHi, RegRingBaseHi, RegProducerAddrHi, RegStatsBaseHi:
      bad = (value[31:8] != '0);
      RegRingSize: bad = (value < 32'd2) || (value > 32'd4096) || ((value & (value - 32'd1)) != '0);
      RegIdleTimeout: bad = (value[31:24] != '0);
      default: bad = 1'b0;
    endcase
    return bad;
  endfunction

  function automatic logic register_writable(logic [23:0] address);
    logic writable;
    unique case (address)
      RegIntStatus, RegIntEnable, RegControl, RegRingConsumer: writable = 1'b1;
      default: writable = 1'b0;
    endcase
    return writable;
  endfunction

  function automatic logic register_lockable(logic [23:0] address);
    logic lockable;
    unique case (address)
      RegFrameStartLo, RegFrameStartHi, RegFrameStopLo, RegFrameStopHi, RegFrameNumber,
          RegLinkEnable, RegHorizon, RegWatchdogLimit, RegPromptWindow, RegDelay, RegPolicy,
          RegTransaxialCount, RegRadialBins, RegTofWidth, RegTofBins, RegHistBasePLo,
          RegHistBasePHi, RegHistBaseDLo, RegHistBaseDHi, RegRingBaseLo, RegRingBaseHi,
          RegRingSize, RegProducerAddrLo, RegProducerAddrHi, RegIdleTimeout, RegStatsBaseLo,
          RegStatsBaseHi:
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
      RegId: register_value = BlockId;
      RegBuild: begin
        register_value[4:0]   = 5'(Links);
        register_value[11:8]  = 4'(CrystalW);
        register_value[21:16] = 6'(CFG.window_depth);
        register_value[29:24] = 6'(CFG.tof_bins_max);
      end
      RegStatus: begin
        register_value[0] = init_done_i;
        register_value[1] = frame_busy_i;
        register_value[2] = frame_open_i;
        register_value[3] = frame_closing_i;
        register_value[4] = swap_pending_i;
      end
      RegIntStatus: register_value[INTERRUPTS-1:0] = int_status_i;
      RegIntEnable: register_value[INTERRUPTS-1:0] = int_enable_q;
      RegArmError: register_value[3:0] = arm_error_i;
      RegFrameStartLo: register_value = frame_start_q[31:0];
      RegFrameStartHi: register_value[15:0] = frame_start_q[47:32];
      RegFrameStopLo: register_value = frame_stop_q[31:0];
      RegFrameStopHi: register_value[15:0] = frame_stop_q[47:32];
      RegFrameNumber: register_value[15:0] = frame_number_q;
      RegTimebaseLo: register_value = timebase_i[31:0];
      RegTimebaseHi: register_value[15:0] = timebase_high_q;
      RegLinkEnable: register_value[Links-1:0] = settings_q.link_enable[Links-1:0];
      RegHorizon: register_value[19:0] = settings_q.horizon;
      RegWatchdogLimit: register_value[19:0] = settings_q.watchdog_limit;
      RegPromptWindow: register_value[9:0] = settings_q.prompt_window;
      RegDelay: register_value[16:0] = settings_q.delay;
      RegPolicy: begin
        register_value[1:0] = settings_q.prompt_policy;
        register_value[9:8] = settings_q.delayed_policy;
      end
      RegTransaxialCount: register_value[12:0] = settings_q.transaxial_count;
      RegRadialBins: register_value[11:0] = settings_q.radial_bins;
      RegTofWidth: register_value[9:0] = settings_q.tof_width;
      RegTofBins: register_value[TOF_BIN_W-1:0] = settings_q.tof_bins;
      RegHistBasePLo: register_value = settings_q.hist_base_prompt[31:0];
      RegHistBasePHi: register_value[7:0] = settings_q.hist_base_prompt[39:32];
      RegHistBaseDLo: register_value = settings_q.hist_base_delayed[31:0];
      RegHistBaseDHi: register_value[7:0] = settings_q.hist_base_delayed[39:32];
      RegRingBaseLo: register_value = settings_q.ring_base[31:0];
      RegRingBaseHi: register_value[7:0] = settings_q.ring_base[39:32];
      RegRingSize: register_value[15:0] = settings_q.ring_size;
      RegRingConsumer: register_value = consumer_q;
      RegRingProducer: register_value = producer_i;
      RegProducerAddrLo: register_value = settings_q.producer_address[31:0];
      RegProducerAddrHi: register_value[7:0] = settings_q.producer_address[39:32];
      RegIdleTimeout: register_value[23:0] = settings_q.idle_timeout;
      RegStatsBaseLo: register_value = settings_q.stats_base[31:0];
      RegStatsBaseHi: register_value[7:0] = settings_q.stats_base[39:32];
      RegLostPrompt: register_value = stage_counters_i[STAGE_CNT_LOST_PROMPT];
      RegLostDelayed: register_value = stage_counters_i[STAGE_CNT_LOST_DELAYED];
      RegLostOther: register_value = stage_counters_i[STAGE_CNT_LOST_OTHER];
      RegLinkStalled: register_value[Links-1:0] = stalled_i;
      default: register_value = '0;
    endcase
  end

  function automatic logic register_readable(logic [23:0] address);
    logic readable;
    unique case (address)
      RegId, RegBuild, RegStatus, RegIntStatus, RegIntEnable, RegControl, RegArmError,
          RegFrameStartLo, RegFrameStartHi, RegFrameStopLo, RegFrameStopHi, RegFrameNumber,
          RegTimebaseLo, RegTimebaseHi, RegLinkEnable, RegHorizon, RegWatchdogLimit,
          RegPromptWindow, RegDelay, RegPolicy, RegTransaxialCount, RegRadialBins, RegTofWidth,
          RegTofBins, RegHistBasePLo, RegHistBasePHi, RegHistBaseDLo, RegHistBaseDHi,
          RegRingBaseLo, RegRingBaseHi, RegRingSize, RegRingConsumer, RegRingProducer,
          RegProducerAddrLo, RegProducerAddrHi, RegIdleTimeout, RegStatsBaseLo, RegStatsBaseHi,
          RegLostPrompt, RegLostDelayed, RegLostOther, RegLinkStalled:
      readable = 1'b1;
      default: readable = 1'b0;
    endcase
    return readable;
  endfunction

  // Accept every pair of different sectors after reset
  function automatic logic [MAX_LINKS-1:0][MAX_LINKS-1:0] accept_reset();
    logic [MAX_LINKS-1:0][MAX_LINKS-1:0] rows;
    rows = '0;
    for (int row = 0; row < Links; row++) begin
      for (int column = row + 1; column < Links; column++) begin
        rows[row][column] = 1'b1;
      end
    end
    return rows;
  endfunction

  function automatic logic [MAX_LINKS-1:0] link_mask();
    logic [MAX_LINKS-1:0] mask;
    mask = '0;
    for (int link = 0; link < Links; link++) begin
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
  assign register_write = (state_q == StateWriteDecode) && (strobe_q == 4'hF) && in_registers
      && !register_refused;
  assign arm_write_o = register_write && (write_address == RegControl) && wdata_q[0];
  assign swap_request_o = wdata_q[1];
  assign arm_check_o = (state_q == StateArmCheck);
  assign int_clear_o = register_write && (write_address == RegIntStatus);
  assign int_clear_mask_o = wdata_q[INTERRUPTS-1:0];

  assign table_address_o = address_q[23:2];
  assign table_wdata_o = wdata_q;
  assign table_write_o = (state_q == StateWriteDecode) && (strobe_q == 4'hF);
  assign table_read_o = (state_q == StateReadDecode);
  assign table_request_o = (state_q == StateTableRequest);

  // Main sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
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
      read_source_q <= ReadRegister;
      link_row_q <= '0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          error_q <= 1'b0;
          if (accept_write) begin
            address_q <= lite_req_i.aw.addr[23:0];
            wdata_q   <= lite_req_i.w.data;
            strobe_q  <= lite_req_i.w.strb;
            state_q   <= StateWriteDecode;
          end else if (accept_read) begin
            address_q <= lite_req_i.ar.addr[23:0];
            state_q   <= StateReadDecode;
          end
        end

        StateWriteDecode: begin
          state_q <= StateWriteResponse;
          if (strobe_q != 4'hF) begin
            error_q <= 1'b1;
          end else if (in_registers) begin
            if (register_refused) begin
              error_q <= 1'b1;
            end else begin
              unique case (write_address)
                // The frame control clears the interrupt status
                RegIntStatus: ;
                RegIntEnable: int_enable_q <= wdata_q[INTERRUPTS-1:0];
                RegControl: begin
                  if (wdata_q[0]) begin
                    state_q <= StateArmCheck;
                  end
                end
                RegFrameStartLo: frame_start_q[31:0] <= wdata_q;
                RegFrameStartHi: frame_start_q[47:32] <= wdata_q[15:0];
                RegFrameStopLo: frame_stop_q[31:0] <= wdata_q;
                RegFrameStopHi: frame_stop_q[47:32] <= wdata_q[15:0];
                RegFrameNumber: frame_number_q <= wdata_q[15:0];
                RegLinkEnable: settings_q.link_enable <= wdata_q[MAX_LINKS-1:0] & link_mask();
                RegHorizon: settings_q.horizon <= wdata_q[19:0];
                RegWatchdogLimit: settings_q.watchdog_limit <= wdata_q[19:0];
                RegPromptWindow: settings_q.prompt_window <= wdata_q[9:0];
                RegDelay: settings_q.delay <= wdata_q[16:0];
                RegPolicy: begin
                  settings_q.prompt_policy  <= bx_policy_e'(wdata_q[1:0]);
                  settings_q.delayed_policy <= bx_policy_e'(wdata_q[9:8]);
                end
                RegTransaxialCount: settings_q.transaxial_count <= wdata_q[12:0];
                RegRadialBins: settings_q.radial_bins <= wdata_q[11:0];
                RegTofWidth: settings_q.tof_width <= wdata_q[9:0];
                RegTofBins: settings_q.tof_bins <= wdata_q[TOF_BIN_W-1:0];
                RegHistBasePLo: settings_q.hist_base_prompt[31:0] <= {wdata_q[31:5], 5'd0};
                RegHistBasePHi: settings_q.hist_base_prompt[39:32] <= wdata_q[7:0];
                RegHistBaseDLo: settings_q.hist_base_delayed[31:0] <= {wdata_q[31:5], 5'd0};
                RegHistBaseDHi: settings_q.hist_base_delayed[39:32] <= wdata_q[7:0];
                RegRingBaseLo: settings_q.ring_base[31:0] <= {wdata_q[31:5], 5'd0};
                RegRingBaseHi: settings_q.ring_base[39:32] <= wdata_q[7:0];
                RegRingSize: settings_q.ring_size <= wdata_q[15:0];
                RegRingConsumer: consumer_q <= wdata_q;
                RegProducerAddrLo: settings_q.producer_address[31:0] <= {wdata_q[31:2], 2'd0};
                RegProducerAddrHi: settings_q.producer_address[39:32] <= wdata_q[7:0];
                RegIdleTimeout: settings_q.idle_timeout <= wdata_q[23:0];
                RegStatsBaseLo: settings_q.stats_base[31:0] <= {wdata_q[31:5], 5'd0};
                RegStatsBaseHi: settings_q.stats_base[39:32] <= wdata_q[7:0];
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
              state_q <= StateTableRequest;
            end
          end else begin
            error_q <= 1'b1;
          end
        end

        StateArmCheck: begin
          state_q <= StateWriteResponse;
        end

        StateReadDecode: begin
          state_q <= StateReadSelect;
          read_source_q <= ReadRegister;
          link_row_q <= link_counters_i[counter_link];
          if (in_registers && register_readable(address_q) && (address_q != RegControl)) begin
            rdata_q <= register_value;
            if (address_q == RegTimebaseLo) begin
              timebase_high_q <= timebase_i[47:32];
            end
          end else if (in_registers && (address_q == RegControl)) begin
            rdata_q <= '0;
          end else if (in_module_base) begin
            rdata_q <= {20'd0, settings_q.module_base[row_index]};
          end else if (in_sector_accept) begin
            rdata_q <= 32'(settings_q.sector_accept[row_index]);
          end else if (in_stage_counters) begin
            rdata_q <= stage_counters_i[stage_index];
          end else if (in_link_counters) begin
            read_source_q <= ReadLinkCounter;
          end else if (table_hit_i) begin
            state_q <= StateTableRequest;
          end else begin
            error_q <= 1'b1;
          end
        end

        StateReadSelect: begin
          if (read_source_q == ReadLinkCounter) begin
            rdata_q <= link_row_q[counter_index];
          end
          state_q <= StateReadResponse;
        end

        StateTableRequest: begin
          if (table_ready_i) begin
            state_q <= StateTableResponse;
          end
        end

        StateTableResponse: begin
          if (table_rsp_valid_i) begin
            if (table_rsp_write_i) begin
              state_q <= StateWriteResponse;
            end else begin
              rdata_q <= table_read_data_i;
              state_q <= StateReadResponse;
            end
          end
        end

        StateWriteResponse: begin
          if (lite_req_i.b_ready) begin
            state_q <= StateIdle;
          end
        end

        StateReadResponse: begin
          if (lite_req_i.r_ready) begin
            state_q <= StateIdle;
          end
        end

        default: state_q <= StateIdle;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StateWriteDecode) |-> $past(
      accept_write
  ));
  ArmCheckAfterHandshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arm_check_o |-> $past(accept_write, 2));
  AcceptWhenIdle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (lite_rsp_o.aw_ready || lite_rsp_o.ar_ready) |-> (state_q == StateIdle));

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
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == StateWriteDecode) && locked);
`endif

endmodule
