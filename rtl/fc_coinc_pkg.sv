`include "fc_coinc_group.svh"

package fc_coinc_pkg;

  import fc_pkg::*;

  // default sizes
  localparam int unsigned GroupMaxDefault = 16;
  localparam int unsigned HistDepthDefault = 512;

  // fixed sizes
  localparam int unsigned MemberOffsetW = 10;
  localparam int unsigned SeqW = 10;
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

  // group at the default member limit, the type of a unit built alone
  `FC_COINC_GROUP_T(group_t, GroupMaxDefault)

endpackage
