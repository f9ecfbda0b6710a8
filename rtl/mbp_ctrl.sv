// Control registers, context flush and event counters

`include "mbp_assert.svh"

module mbp_ctrl
  import mbp_pkg::*;
#(
    parameter int unsigned NumEventSources = UnitEventSources
) (
    input logic clk_i,
    input logic rst_ni,

    // Register bus
    input  apb_req_t apb_i,
    output apb_rsp_t apb_o,

    output cfg_t cfg_o,

    input logic init_busy_i,

    // Context flush
    input  logic flush_req_i,
    input  logic commit_pending_i,
    input  logic train_idle_i,
    output logic pred_hold_o,
    output logic flush_o,

    // Performance events
    input  events_t       [NumEventSources-1:0] unit_events_i,
    input  event_counts_t                       event_counts_i,
    output events_t                             events_o
);

  typedef logic [ApbAddrWidth-1:0] apb_addr_t;
  typedef logic [ApbDataWidth-1:0] apb_data_t;

  // Register map
  localparam apb_addr_t AddrCtrl = 12'h000;
  localparam apb_addr_t AddrLatency = 12'h004;
  localparam apb_addr_t AddrHint = 12'h008;
  localparam apb_addr_t AddrTrain = 12'h00C;
  localparam apb_addr_t AddrStatus = 12'h010;
  localparam apb_addr_t AddrPf = 12'h014;
  localparam apb_addr_t AddrCounterBase = 12'h100;

  localparam int unsigned CounterWidth = 32;
  localparam int unsigned CounterIdxWidth = $clog2(NumEvents);

  typedef logic [CounterWidth-1:0] counter_t;

  // Find the counter of an event field
  function automatic int unsigned counter_of(input events_t field);
    for (int unsigned b = 0; b < NumEvents; b++) begin
      if (field[b]) return NumEvents - 1 - b;
    end
    return 0;
  endfunction

  // Counters that take a count instead of a bit
  localparam events_t TrainDropField = '{train_drop: 1'b1, default: 1'b0};
  localparam events_t UpdateDropField = '{update_drop: 1'b1, default: 1'b0};
  localparam events_t ConfUpField = '{mp_conf_up: 1'b1, default: 1'b0};
  localparam events_t ConfDownField = '{mp_conf_down: 1'b1, default: 1'b0};
  localparam int unsigned TrainDropCounter = counter_of(TrainDropField);
  localparam int unsigned UpdateDropCounter = counter_of(UpdateDropField);
  localparam int unsigned ConfUpCounter = counter_of(ConfUpField);
  localparam int unsigned ConfDownCounter = counter_of(ConfDownField);

  // CTRL fields
  localparam int unsigned CtrlUbtbEn = 0;
  localparam int unsigned CtrlTageEn = 1;
  localparam int unsigned CtrlVpcEn = 2;
  localparam int unsigned CtrlRasEn = 3;
  localparam int unsigned CtrlMppEn = 4;
  localparam int unsigned CtrlUpdateMax = 5;
  localparam int unsigned CtrlPfEn = 6;
  localparam int unsigned CtrlSwFlush = 8;

  // LATENCY fields
  localparam int unsigned LatencyThresholdLsb = 0;
  localparam int unsigned LatencyWeightLsb = 16;

  // Reset values
  localparam cfg_t CfgReset = '{
      ubtb_en: 1'b1,
      tage_en: 1'b1,
      vpc_en: 1'b1,
      ras_en: 1'b1,
      mpp_en: 1'b1,
      update_max: 1'b0,
      lat_threshold: 12'h280,
      lat_weight: 4'd3,
      hint_conf: 3'd4,
      starve_limit: 8'd16,
      pf_en: 1'b1,
      pf_dist: 7'd32
  };

  typedef enum logic [1:0] {
    FlushIdle,
    FlushDrain,
    FlushPulse
  } flush_state_e;

  cfg_t                               cfg_q;
  cfg_t                               cfg_d;
  flush_state_e                       flush_state_q;
  flush_state_e                       flush_state_d;
  logic                               ready_q;
  counter_t                           counter_q     [NumEvents];

  logic                               access;
  logic                               counter_hit;
  logic         [CounterIdxWidth-1:0] counter_index;
  logic                               mapped;
  logic                               read_only;
  logic                               bus_error;
  logic                               write_en;
  apb_data_t                          write_mask;
  apb_data_t                          read_data;
  apb_data_t                          read_data_q;
  apb_data_t                          ctrl_image;
  apb_data_t                          latency_image;
  apb_data_t                          hint_image;
  apb_data_t                          train_image;
  apb_data_t                          status_image;
  apb_data_t                          pf_image;
  logic                               sw_flush;
  logic                               flush_request;
  events_t                            events;

  // Protection attributes are not checked, and every access is served alike
  logic                               unused_prot;
  assign unused_prot = ^apb_i.pprot;

  // Decode the address
  assign access = apb_i.psel && apb_i.penable;
  assign counter_index = apb_i.paddr[2+:CounterIdxWidth];
  assign counter_hit = apb_i.paddr[ApbAddrWidth-1:8] == AddrCounterBase[ApbAddrWidth-1:8]
      && apb_i.paddr[7:2] < 6'(NumEvents) && apb_i.paddr[1:0] == 2'b00;

  always_comb begin
    case (apb_i.paddr)
      AddrCtrl, AddrLatency, AddrHint, AddrTrain, AddrPf: begin
        mapped    = 1'b1;
        read_only = 1'b0;
      end
      AddrStatus: begin
        mapped    = 1'b1;
        read_only = 1'b1;
      end
      default: begin
        mapped    = counter_hit;
        read_only = counter_hit;
      end
    endcase
  end

  assign bus_error = !mapped || (apb_i.pwrite && read_only);
  assign write_en  = access && ready_q && apb_i.pwrite && !bus_error;

  // Expand byte strobes
  for (genvar b = 0; b < ApbDataWidth / 8; b++) begin : g_strobe
    assign write_mask[8*b+:8] = {8{apb_i.pstrb[b]}};
  end

  // Merge a write into a register image
  function automatic apb_data_t merge(input apb_data_t image, input apb_data_t data,
                                      input apb_data_t mask);
    return (image & ~mask) | (data & mask);
  endfunction

  // Register images as read
  always_comb begin
    ctrl_image = '0;
    ctrl_image[CtrlUbtbEn] = cfg_q.ubtb_en;
    ctrl_image[CtrlTageEn] = cfg_q.tage_en;
    ctrl_image[CtrlVpcEn] = cfg_q.vpc_en;
    ctrl_image[CtrlRasEn] = cfg_q.ras_en;
    ctrl_image[CtrlMppEn] = cfg_q.mpp_en;
    ctrl_image[CtrlUpdateMax] = cfg_q.update_max;
    ctrl_image[CtrlPfEn] = cfg_q.pf_en;
    latency_image = '0;
    latency_image[LatencyThresholdLsb+:BltAvgWidth] = cfg_q.lat_threshold;
    latency_image[LatencyWeightLsb+:4] = cfg_q.lat_weight;
  end

  assign hint_image   = apb_data_t'(cfg_q.hint_conf);
  assign train_image  = apb_data_t'(cfg_q.starve_limit);
  assign status_image = apb_data_t'({flush_state_q != FlushIdle, init_busy_i});
  assign pf_image     = apb_data_t'(cfg_q.pf_dist);

  // Apply register writes
  always_comb begin
    apb_data_t image;
    cfg_d = cfg_q;
    sw_flush = 1'b0;
    image = '0;
    if (write_en) begin
      case (apb_i.paddr)
        AddrCtrl: begin
          image = merge(ctrl_image, apb_i.pwdata, write_mask);
          cfg_d.ubtb_en = image[CtrlUbtbEn];
          cfg_d.tage_en = image[CtrlTageEn];
          cfg_d.vpc_en = image[CtrlVpcEn];
          cfg_d.ras_en = image[CtrlRasEn];
          cfg_d.mpp_en = image[CtrlMppEn];
          cfg_d.update_max = image[CtrlUpdateMax];
          cfg_d.pf_en = image[CtrlPfEn];
          sw_flush = apb_i.pstrb[CtrlSwFlush/8] && apb_i.pwdata[CtrlSwFlush];
        end
        AddrLatency: begin
          image = merge(latency_image, apb_i.pwdata, write_mask);
          cfg_d.lat_threshold = image[LatencyThresholdLsb+:BltAvgWidth];
          cfg_d.lat_weight = image[LatencyWeightLsb+:4];
        end
        AddrHint: begin
          image = merge(hint_image, apb_i.pwdata, write_mask);
          cfg_d.hint_conf = image[MptConfWidth-1:0];
        end
        AddrTrain: begin
          image = merge(train_image, apb_i.pwdata, write_mask);
          cfg_d.starve_limit = image[7:0];
        end
        AddrPf: begin
          image = merge(pf_image, apb_i.pwdata, write_mask);
          cfg_d.pf_dist = image[PfDistWidth-1:0];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else begin
      cfg_q <= cfg_d;
    end
  end

  assign cfg_o = cfg_q;

  // Read data
  always_comb begin
    read_data = '0;
    case (apb_i.paddr)
      AddrCtrl: read_data = ctrl_image;
      AddrLatency: read_data = latency_image;
      AddrHint: read_data = hint_image;
      AddrTrain: read_data = train_image;
      AddrStatus: read_data = status_image;
      AddrPf: read_data = pf_image;
      default: begin
        for (int unsigned i = 0; i < NumEvents; i++) begin
          if (counter_hit && counter_index == CounterIdxWidth'(i)) read_data = counter_q[i];
        end
      end
    endcase
  end

  // Hold pready low in reset, so that no transfer completes before the
  // registers leave reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Sample the read data in the setup phase, so that the bus output comes from a register. A
  // transfer set up in reset samples again in the first cycle after it, while pready is still
  // low, so that it returns the registers out of reset instead of 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (apb_i.psel && (!apb_i.penable || !ready_q)) begin
      read_data_q <= apb_i.pwrite ? '0 : read_data;
    end
  end

  assign apb_o.pready  = ready_q;
  assign apb_o.pslverr = access && ready_q && bus_error;
  assign apb_o.prdata  = read_data_q;

  // Flush sequence. A request that arrives during the drain joins it.
  assign flush_request = flush_req_i || sw_flush;

  always_comb begin
    flush_state_d = flush_state_q;
    case (flush_state_q)
      FlushIdle: begin
        if (flush_request) flush_state_d = FlushDrain;
      end
      FlushDrain: begin
        if (!commit_pending_i && train_idle_i) flush_state_d = FlushPulse;
      end
      // A request in the clear cycle may follow commits that the drain did not see
      FlushPulse: begin
        flush_state_d = flush_request ? FlushDrain : FlushIdle;
      end
      default: begin
        flush_state_d = FlushIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_state_q <= FlushIdle;
    end else begin
      flush_state_q <= flush_state_d;
    end
  end

  assign pred_hold_o = flush_state_q != FlushIdle;
  assign flush_o = flush_state_q == FlushPulse;

  // Combine unit events with the flush pulse. The counted events come only as counts, and their
  // bit shows a cycle with at least one occurrence.
  always_comb begin
    events = '0;
    for (int unsigned s = 0; s < NumEventSources; s++) begin
      events = events | unit_events_i[s];
    end
    events.context_flush = events.context_flush | flush_o;
    events.train_drop    = event_counts_i.train_drop != '0;
    events.update_drop   = event_counts_i.update_drop != '0;
    events.mp_conf_up    = event_counts_i.mp_conf_up != '0;
    events.mp_conf_down  = event_counts_i.mp_conf_down != '0;
  end

  // Register the events and counts before the outputs and the counters, so that no unit path
  // reaches a top-level port or a counter's adder
  events_t       events_q;
  event_counts_t counts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      counts_q <= '0;
    end else begin
      events_q <= events;
      counts_q <= event_counts_i;
    end
  end

  assign events_o = events_q;

  // Count events. Counter 0 is the first field of events_t, its top bit. The counted events
  // add their whole count, and the others keep a plain incrementer.
  for (genvar i = 0; i < NumEvents; i++) begin : g_counter
    counter_t added;

    if (i == TrainDropCounter) begin : g_train_drop
      assign added = counter_t'(counts_q.train_drop);
    end else if (i == UpdateDropCounter) begin : g_drop
      assign added = counter_t'(counts_q.update_drop);
    end else if (i == ConfUpCounter) begin : g_up
      assign added = counter_t'(counts_q.mp_conf_up);
    end else if (i == ConfDownCounter) begin : g_down
      assign added = counter_t'(counts_q.mp_conf_down);
    end else begin : g_bit
      assign added = counter_t'(1);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[i] <= '0;
      end else if (events_q[NumEvents-1-i]) begin
        counter_q[i] <= counter_q[i] + added;
      end
    end
  end

  // Checks
  `MBP_ASSERT_INIT(CountersFitWindow, NumEvents <= 64)
  `MBP_ASSERT_KNOWN(SelectKnown, apb_i.psel, clk_i, rst_ni)
  `MBP_ASSERT(AccessKnown, apb_i.psel |-> !$isunknown({apb_i.penable, apb_i.pwrite, apb_i.paddr}),
              clk_i, rst_ni)
  `MBP_ASSERT(WriteDataKnown, apb_i.psel && apb_i.pwrite |-> !$isunknown(apb_i.pwdata), clk_i,
              rst_ni)
  `MBP_ASSERT(StrobeKnown, apb_i.psel && apb_i.pwrite |-> !$isunknown(apb_i.pstrb), clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(FlushInputsKnown, {flush_req_i, commit_pending_i, train_idle_i, init_busy_i},
                    clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(EventsKnown, unit_events_i, clk_i, rst_ni)
  `MBP_ASSERT_KNOWN(CountsKnown, event_counts_i, clk_i, rst_ni)
  `MBP_ASSERT(FlushIsPulse, flush_o |=> !flush_o, clk_i, rst_ni)
  `MBP_ASSERT(FlushUnderHold, flush_o |-> pred_hold_o, clk_i, rst_ni)
  `MBP_ASSERT(HoldReleasedAfterFlush, flush_o && !flush_request |=> !pred_hold_o, clk_i, rst_ni)
  `MBP_ASSERT(RequestInClearDrains, flush_o && flush_request |=> pred_hold_o && !flush_o, clk_i,
              rst_ni)
  `MBP_ASSERT(FlushAfterDrain, flush_o |-> $past(!commit_pending_i && train_idle_i), clk_i, rst_ni)
  `MBP_ASSERT(ErrorOnlyInAccess, apb_o.pslverr |-> access, clk_i, rst_ni)
  `MBP_ASSERT(SetupBeforeAccess, access |-> $past(apb_i.psel), clk_i, rst_ni)
  `MBP_COVER(RequestMerged, pred_hold_o && !flush_o && flush_request, clk_i, rst_ni)
  `MBP_COVER(RequestInClear, flush_o && flush_request, clk_i, rst_ni)

endmodule
