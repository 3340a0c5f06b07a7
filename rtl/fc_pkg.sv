package fc_pkg;

  // block size
  localparam int unsigned MaxLinks = 32;
  localparam int unsigned LinkW = 5;
  localparam int unsigned CrystalsPerLink = 1024;
  localparam int unsigned LocalW = 11;
  localparam int unsigned LocalCrystalW = 10;
  localparam int unsigned CrystalW = 15;
  localparam int unsigned RingW = 6;
  localparam int unsigned OffsetW = 4;
  localparam int unsigned TransW = 9;
  localparam int unsigned TransPerRing = 512;
  localparam int unsigned Rings = 64;

  // time, 15.625 ps per LSB
  localparam int unsigned TimeW = 48;
  localparam int unsigned LowTimeW = 37;
  localparam int unsigned FifoTimeW = 41;
  localparam int unsigned LsbPerNs = 64;
  localparam int unsigned CalSlack = 256;
  localparam int unsigned DefaultSkew = 128000;
  localparam int unsigned SkewW = 20;
  localparam int unsigned StallAdvance = 150;
  localparam int unsigned WindowW = 10;
  localparam int unsigned DelayW = 17;

  // single fields
  localparam int unsigned BeatW = 64;
  localparam int unsigned EnergyW = 12;
  localparam int unsigned TimeOffsetW = 9;
  localparam int unsigned GainW = 14;
  localparam int unsigned GainFrac = 12;
  localparam int unsigned EnergyOffsetW = 10;

  // events and addressing
  localparam int unsigned DtW = 12;
  localparam int unsigned TofW = 5;
  localparam int unsigned TofBinsW = 6;
  localparam int unsigned TofHalfW = 12;
  localparam int unsigned TofRecipW = 16;
  localparam int unsigned TofShift = 16;
  localparam int unsigned ViewW = 8;
  localparam int unsigned RadialW = 9;
  localparam int unsigned RadialHalfW = 9;
  localparam int unsigned PlaneW = 13;
  localparam int unsigned SegmentW = 5;
  localparam int unsigned SpanEntries = 127;
  localparam int unsigned StrideW = 32;
  localparam int unsigned Modules = 32;

  // memory side
  localparam int unsigned AddrW = 40;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned RecordW = 64;
  localparam int unsigned RecordsPerBeat = AxiDataW / RecordW;
  localparam int unsigned HistLines = 32;
  localparam int unsigned HistLineW = 5;
  localparam int unsigned CounterW = 16;
  localparam int unsigned CountersPerLine = AxiDataW / CounterW;
  localparam logic [AxiIdW-1:0] ListModeId = 6'h20;
  localparam logic [AxiIdW-1:0] HistWriteId = 6'h21;

  // configuration side
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned StatW = 32;
  localparam int unsigned SwitchNumW = 12;
  localparam int unsigned FlushW = 16;
  localparam int unsigned AgeW = 16;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [CrystalW-1:0] crystal_t;
  typedef logic [EnergyW-1:0] energy_t;
  typedef logic [AddrW-1:0] addr_t;

  // time with its valid bit
  typedef struct packed {
    logic  valid;
    time_t value;
  } wmark_t;

  typedef enum logic [1:0] {
    BeatSingle    = 2'b00,
    BeatHeartbeat = 2'b01,
    BeatReserved2 = 2'b10,
    BeatReserved3 = 2'b11
  } beat_kind_e;

  typedef struct packed {
    beat_kind_e          kind;
    logic                pileup;
    logic                reserved;
    energy_t             energy;
    logic [LocalW-1:0]   local_index;
    logic [LowTimeW-1:0] time_low;
  } beat_single_t;

  typedef struct packed {
    beat_kind_e  kind;
    logic [13:0] reserved;
    time_t       module_time;
  } beat_heartbeat_t;

  // link fifo word, upper time bits restored on read
  typedef struct packed {
    logic                     pileup;
    energy_t                  energy;
    logic [LocalCrystalW-1:0] local_crystal;
    logic [FifoTimeW-1:0]     time_low;
  } fifo_word_t;

  // single in raw-time order
  typedef struct packed {
    time_t    raw_time;
    crystal_t crystal;
    energy_t  energy;
    logic     pileup;
  } raw_single_t;

  typedef struct packed {
    logic [5:0]                      reserved;
    logic                            dead;
    energy_t                         energy_upper;
    energy_t                         energy_lower;
    logic signed [EnergyOffsetW-1:0] energy_offset;
    logic [GainW-1:0]                energy_gain;
    logic signed [TimeOffsetW-1:0]   time_offset;
  } cal_entry_t;

  typedef enum logic [1:0] {
    PolicyTakeAll       = 2'd0,
    PolicyKillAll       = 2'd1,
    PolicyHighestEnergy = 2'd2,
    PolicyReserved      = 2'd3
  } policy_e;

  typedef struct packed {
    logic table_swap;
    logic new_frame;
    logic gate;
  } switch_flags_t;

  typedef enum logic {
    ItemSingle = 1'b0,
    ItemToken  = 1'b1
  } item_kind_e;

  // calibrated single or switch token; a token carries the cut time
  typedef struct packed {
    item_kind_e    kind;
    logic          epoch;
    time_t         cal_time;
    crystal_t      crystal;
    energy_t       energy;
    switch_flags_t flags;
    logic          late;
  } cal_item_t;

  // coincidence event or epoch-close token
  typedef struct packed {
    item_kind_e            kind;
    logic                  epoch;
    logic                  delayed;
    crystal_t              crystal_a;
    crystal_t              crystal_b;
    logic signed [DtW-1:0] dt;
    time_t                 open_time;
    switch_flags_t         flags;
    logic                  late;
  } event_t;

  // addressed event or epoch-close token
  typedef struct packed {
    item_kind_e          kind;
    logic                epoch;
    logic                delayed;
    logic                to_list;
    logic                to_hist;
    crystal_t            crystal_a;
    crystal_t            crystal_b;
    logic [TofW-1:0]     tof;
    logic [ViewW-1:0]    view;
    logic [RadialW-1:0]  radial;
    logic [PlaneW-1:0]   plane;
    logic [SegmentW-1:0] segment;
    time_t               open_time;
    switch_flags_t       flags;
    logic                late;
  } lor_event_t;

  typedef struct packed {
    logic                     valid;
    logic [SegmentW-1:0]      segment;
    logic signed [PlaneW-1:0] plane_base;
  } span_entry_t;

  // per-bank settings of each unit
  typedef struct packed {logic pileup_reject;} calib_bank_t;

  typedef struct packed {
    logic [WindowW-1:0] window;
    logic [DelayW-1:0]  delay;
    policy_e            policy;
  } coinc_bank_t;

  typedef struct packed {
    logic                   list_prompt_en;
    logic                   list_delayed_en;
    logic                   hist_prompt_en;
    logic                   hist_delayed_en;
    logic [RadialHalfW-1:0] radial_half;
    logic [TofHalfW-1:0]    tof_half;
    logic [TofRecipW-1:0]   tof_recip;
    logic [TofBinsW-1:0]    tof_bins;
  } lor_bank_t;

  typedef struct packed {
    addr_t              hist_prompt_base;
    addr_t              hist_delayed_base;
    logic [StrideW-1:0] stride_plane;
    logic [StrideW-1:0] stride_view;
    logic [StrideW-1:0] stride_radial;
  } hist_bank_t;

  // scalar settings of one bank, held in the register block
  typedef struct packed {
    calib_bank_t calib;
    coinc_bank_t coinc;
    lor_bank_t   lor;
    hist_bank_t  hist;
  } bank_cfg_t;

  // banked tables kept in their units
  localparam int unsigned TableWordW = 7;

  typedef enum logic {
    BankTableFov  = 1'b0,
    BankTableSpan = 1'b1
  } bank_table_e;

  // one word access per cycle; the read side is combinational
  typedef struct packed {
    logic                  write;
    logic                  bank;
    bank_table_e           target;
    logic [TableWordW-1:0] index;
    logic [ApbDataW-1:0]   data;
    logic [ApbDataW/8-1:0] strb;
  } table_bus_t;

  // copy of the source bank into the other one
  typedef struct packed {
    logic valid;
    logic source;
  } bank_copy_t;

  // settings that are not banked
  typedef struct packed {
    logic [MaxLinks-1:0] link_enable;
    logic [SkewW-1:0]    skew;
    logic [FlushW-1:0]   flush_cycles;
    logic [AgeW-1:0]     hist_age_cycles;
    addr_t               ring_base;
    logic [31:0]         ring_size;
    logic                ring_read_lap;
    logic [31:0]         ring_read_offset;
    logic [31:0]         ring_threshold;
  } global_cfg_t;

  // switch request from the register block
  typedef struct packed {
    logic          arm;
    logic          cancel;
    time_t         switch_time;
    switch_flags_t flags;
  } switch_req_t;

  // table access announced one cycle ahead of the request
  typedef struct packed {
    logic valid;
    logic write;
    logic bank;
  } table_notice_t;

  typedef struct packed {
    logic  fired;
    logic  cancelled;
    logic  late;
    time_t cut_time;
    logic  new_epoch;
    logic  new_table_bank;
  } switch_ack_t;

  typedef enum logic [1:0] {
    RecordPrompt  = 2'd0,
    RecordDelayed = 2'd1,
    RecordFrame   = 2'd2,
    RecordGate    = 2'd3
  } record_kind_e;

  typedef struct packed {
    record_kind_e    kind;
    logic            lap;
    logic [TofW-1:0] tof;
    crystal_t        crystal_a;
    crystal_t        crystal_b;
    logic [25:0]     time_ns;
  } event_record_t;

  typedef struct packed {
    record_kind_e          kind;
    logic                  lap;
    logic                  late;
    logic [SwitchNumW-1:0] number;
    time_t                 cut_time;
  } marker_record_t;

  // axi channel payloads
  typedef struct packed {
    logic [AxiIdW-1:0]  id;
    addr_t              addr;
    logic [AxiLenW-1:0] len;
  } axi_addr_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_wdata_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } axi_bresp_t;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } axi_rdata_t;


  // event counter strobes, one bit per reason
  typedef enum int unsigned {
    CntFormat       = 0,
    CntNoReference  = 1,
    CntBadCrystal   = 2,
    CntLate         = 3,
    CntOutOfOrder   = 4,
    CntMerged       = 5,
    CntEnergyWindow = 6,
    CntDead         = 7,
    CntPileup       = 8,
    CntReorderDrop  = 9,
    CntPromptOver   = 10,
    CntDelayedOver  = 11,
    CntHistoryLost  = 12,
    CntFovReject    = 13,
    CntRadialReject = 14,
    CntRingReject   = 15,
    CntPrompts      = 16,
    CntDelayeds     = 17,
    CntRecords      = 18,
    CntRecordsDrop  = 19,
    CntRecordsLost  = 20,
    CntHistIncr     = 21,
    CntHistSat      = 22,
    CntHistLost     = 23,
    CntAxiError     = 24,
    CntLinkDisabled = 25
  } counter_e;

  localparam int unsigned NumCounters = 26;
  localparam int unsigned CountStepW = 3;

  typedef logic [CountStepW-1:0] count_step_t;

  // counter strobes of the pipeline units, the link reasons and errors arrive separately
  typedef struct packed {
    count_step_t merged;
    count_step_t energy_window;
    count_step_t dead;
    count_step_t pileup;
    count_step_t reorder_drop;
    count_step_t prompt_over;
    count_step_t delayed_over;
    count_step_t history_lost;
    count_step_t fov_reject;
    count_step_t radial_reject;
    count_step_t ring_reject;
    count_step_t prompts;
    count_step_t delayeds;
    count_step_t records;
    count_step_t records_drop;
    count_step_t records_lost;
    count_step_t hist_incr;
    count_step_t hist_sat;
  } unit_count_t;

  // per-link outcome of one beat
  typedef struct packed {
    logic accepted;
    logic format;
    logic no_reference;
    logic bad_crystal;
    logic late;
    logic out_of_order;
    logic flushed;
    logic disabled;
  } link_stat_t;

  typedef struct packed {
    logic              valid;
    addr_t             addr;
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
    logic              read;
  } axi_error_t;

  // interrupt sources
  typedef enum int unsigned {
    IrqSwitchDone = 0,
    IrqFrameDone  = 1,
    IrqLateArm    = 2,
    IrqRingLevel  = 3,
    IrqRingFull   = 4,
    IrqMarkerLost = 5,
    IrqAxiError   = 6,
    IrqLinkError  = 7
  } irq_e;

  localparam int unsigned NumIrqs = 8;

  // bytes of a register write
  function automatic logic [ApbDataW-1:0] strobe_merge(input logic [ApbDataW-1:0] old_word,
                                                       input logic [ApbDataW-1:0] data,
                                                       input logic [ApbDataW/8-1:0] strb);
    logic [ApbDataW-1:0] result;
    for (int unsigned byte_index = 0; byte_index < ApbDataW / 8; byte_index++) begin
      result[byte_index*8+:8] = strb[byte_index] ? data[byte_index*8+:8] : old_word[byte_index*8+:8];
    end
    return result;
  endfunction

  // modulo 2^48 order by the sign of the difference
  function automatic logic time_before(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return diff[TimeW-1];
  endfunction

endpackage
