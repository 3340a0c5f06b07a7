package fc_dig_pkg;

  import fc_pkg::*;

  // block size
  localparam int unsigned MaxChannels = 64;
  localparam int unsigned ChannelW = 6;
  localparam int unsigned SampleW = 12;
  localparam logic [SampleW-1:0] FullScale = '1;

  // time
  localparam int unsigned CycleLsb = 256;
  localparam int unsigned CycleShift = 8;
  localparam int unsigned CycleCountW = TimeW - CycleShift;
  localparam int unsigned DigTimeOffsetW = 32;
  localparam int unsigned CascadeSkewW = SkewW;
  localparam int unsigned DefaultCascadeSkew = 128000;

  // channel arithmetic
  localparam int unsigned SignalW = SampleW + 1;
  localparam int unsigned CfdW = SignalW + 5;
  localparam int unsigned PileupW = SignalW + 1;
  localparam int unsigned EnergySumW = SignalW + 6;
  localparam int unsigned BaselineFracW = 8;
  localparam int unsigned BaselineAccW = SampleW + BaselineFracW;

  // channel settings
  localparam int unsigned CfdDelayW = 4;
  localparam int unsigned MaxCfdDelay = 8;
  localparam int unsigned CfdFractionW = 4;
  localparam int unsigned PileupDelayW = 2;
  localparam int unsigned GateW = 6;
  localparam int unsigned PreW = 3;
  localparam int unsigned InspectW = 7;
  localparam int unsigned EnergyShiftW = 4;
  localparam int unsigned BaselineShiftW = 3;
  localparam int unsigned RearmHoldW = 2;
  localparam int unsigned ShapeRatioW = 9;
  localparam int unsigned ShapeMarginW = 16;
  localparam int unsigned CfdArmW = 12;

  // pulse window rules, in samples from the trigger
  localparam int unsigned CfdLookback = 3;
  localparam int unsigned TailLookback = 4;
  localparam int unsigned PileupBlank = 2;
  localparam int unsigned InspectExtra = 3;
  localparam int unsigned PeakSamples = 5;
  localparam int unsigned RearmRun = 4;
  localparam int unsigned RecordQueueDepth = 2;

  // interpolation and fine time
  localparam int unsigned FractionW = 8;
  localparam int unsigned FineEntries = 256;
  localparam int unsigned FineW = 10;
  localparam int signed FineMin = -(2 ** (FineW - 1));

  // ordering and link
  localparam int unsigned SortDepth = 32;
  localparam int unsigned CascadeFifoDepth = 16;
  localparam int unsigned OutputDepth = 8;
  localparam int unsigned HeartbeatIntervalW = 4;
  localparam int unsigned MinHeartbeatInterval = 2;
  localparam int unsigned MaxHeartbeatInterval = 12;

  typedef logic [CycleCountW-1:0] cycle_t;
  typedef logic [SampleW-1:0] sample_t;
  typedef logic signed [SignalW-1:0] signal_t;
  typedef logic signed [CfdW-1:0] cfd_t;
  typedef logic signed [EnergySumW-1:0] energy_sum_t;
  typedef logic [ChannelW-1:0] channel_t;
  typedef logic [LocalCrystalW-1:0] local_crystal_t;
  typedef logic signed [FineW-1:0] fine_t;

  typedef enum logic [1:0] {
    ChanIdle = 2'd0,
    ChanGate = 2'd1,
    ChanTail = 2'd2
  } chan_state_e;

  // settings shared by every channel
  typedef struct packed {
    logic [CfdDelayW-1:0]      cfd_delay;
    logic [CfdFractionW-1:0]   cfd_fraction;
    logic [PileupDelayW-1:0]   pileup_delay;
    sample_t                   hysteresis;
    sample_t                   pileup_threshold;
    logic                      pileup_reject;
    logic [GateW-1:0]          gate;
    logic [PreW-1:0]           pre;
    logic [InspectW-1:0]       inspect;
    logic [EnergyShiftW-1:0]   energy_shift;
    logic [BaselineShiftW-1:0] baseline_shift;
    logic [RearmHoldW-1:0]     rearm_hold;
    logic [CfdArmW-1:0]        cfd_arm;
  } pulse_cfg_t;

  typedef struct packed {
    logic [ShapeRatioW-1:0]  ratio;
    logic [ShapeMarginW-1:0] margin;
  } shape_cfg_t;

  typedef struct packed {
    logic    enable;
    sample_t threshold;
    sample_t baseline;
  } chan_cfg_t;

  typedef struct packed {
    logic                             enable;
    logic                             cascade_enable;
    logic signed [DigTimeOffsetW-1:0] time_offset;
    logic [HeartbeatIntervalW-1:0]    heartbeat_interval;
    logic [CascadeSkewW-1:0]          cascade_skew;
    pulse_cfg_t                       pulse;
    shape_cfg_t                       shape;
  } dig_cfg_t;

  // record in a channel queue, the time is that of sample m-1 without the offset
  typedef struct packed {
    time_t                   sample_time;
    cfd_t                    cfd_before;
    cfd_t                    cfd_after;
    energy_sum_t             energy_sum;
    logic [EnergyShiftW-1:0] energy_shift;
    logic                    pileup;
  } queue_entry_t;

  // record with its channel number, which the collect tree fills in
  typedef struct packed {
    channel_t                channel;
    time_t                   sample_time;
    cfd_t                    cfd_before;
    cfd_t                    cfd_after;
    energy_sum_t             energy_sum;
    logic [EnergyShiftW-1:0] energy_shift;
    logic                    pileup;
  } chan_record_t;

  // interpolated or upstream single in full time
  typedef struct packed {
    time_t             single_time;
    logic [LocalW-1:0] local_index;
    energy_t           energy;
    logic              pileup;
    logic              reserved;
  } dig_single_t;

  // time base
  typedef struct packed {
    logic  arm;
    time_t value;
  } time_load_t;

  typedef struct packed {
    logic armed;
    logic applied;
    logic refused;
  } time_status_t;

  // fine-time table access
  typedef struct packed {
    logic                 valid;
    logic [FractionW-1:0] index;
    fine_t                value;
  } fine_write_t;

  // counter events, one bit per event and cycle
  typedef struct packed {
    logic trigger;
    logic sent;
    logic flagged;
    logic pileup_loss;
    logic queue_loss;
    logic no_crossing;
    logic saturated;
  } chan_count_t;

  localparam int unsigned ChanCounters = 7;

  typedef struct packed {
    logic single;
    logic heartbeat;
    logic reserved;
    logic drop_reserved;
    logic drop_no_reference;
    logic drop_backward;
    logic drop_late;
  } casc_count_t;

  typedef enum int unsigned {
    DigCntCascadeSingle    = 0,
    DigCntCascadeHeartbeat = 1,
    DigCntCascadeReserved  = 2,
    DigCntDropReserved     = 3,
    DigCntDropNoReference  = 4,
    DigCntDropBackward     = 5,
    DigCntDropLate         = 6,
    DigCntHeartbeatSent    = 7,
    DigCntSortDrop         = 8
  } dig_counter_e;

  localparam int unsigned DigCounters = 9;

  typedef enum int unsigned {
    DigIrqLoadRefused = 0,
    DigIrqLoadApplied = 1,
    DigIrqQueueLoss   = 2,
    DigIrqCascadeDrop = 3
  } dig_irq_e;

  localparam int unsigned DigIrqs = 4;

endpackage
