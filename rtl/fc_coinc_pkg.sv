package fc_coinc_pkg;

  import fc_pkg::*;

  // group and history sizes
  localparam int unsigned GroupMax = 16;
  localparam int unsigned GroupIndexW = 4;
  localparam int unsigned SizeW = 5;
  localparam logic [SizeW-1:0] SizeOver = SizeW'(GroupMax + 1);
  localparam int unsigned MemberOffsetW = 10;
  localparam int unsigned HistDepth = 512;
  localparam int unsigned HistAddrW = 9;
  localparam int unsigned SeqW = 10;
  localparam int unsigned LossLimit = 448;
  localparam int unsigned BacklogStall = 48;
  localparam int unsigned BacklogMax = 56;
  localparam int unsigned HoldDepth = 32;
  localparam int unsigned CloseOffsetW = 11;

  // member of a prompt or delayed window, time relative to the window start
  typedef struct packed {
    crystal_t                 crystal;
    logic [MemberOffsetW-1:0] offset;
  } member_t;

  typedef struct packed {
    time_t    cal_time;
    crystal_t crystal;
    energy_t  energy;
  } hist_entry_t;

  typedef enum logic [1:0] {
    GroupPairs  = 2'd0,
    GroupSwitch = 2'd1,
    GroupClose  = 2'd2
  } group_kind_e;

  // closed group, or the switch and close items that travel between groups
  typedef struct packed {
    group_kind_e            kind;
    logic                   epoch;
    policy_e                policy;
    time_t                  open_time;
    switch_flags_t          flags;
    logic                   late;
    crystal_t               opener;
    logic [SeqW-1:0]        last_seq;
    logic [SizeW-1:0]       size;
    logic [SizeW-1:0]       prompt_count;
    member_t [GroupMax-1:0] member;
    logic [SizeW-1:0]       delayed_size;
    logic                   delayed_lost;
    member_t [GroupMax-1:0] delayed_member;
  } group_t;

  function automatic logic [SizeW-1:0] size_step(input logic [SizeW-1:0] size);
    return (size == SizeOver) ? size : size + 1'b1;
  endfunction

endpackage
