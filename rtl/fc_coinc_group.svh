`ifndef FC_COINC_GROUP_SVH
`define FC_COINC_GROUP_SVH

// closed group, or the switch and close items that travel between groups, with room for
// group_max members in each window
`define FC_COINC_GROUP_T(name, group_max) \
  typedef struct packed { \
    group_kind_e                        kind; \
    logic                               epoch; \
    policy_e                            policy; \
    time_t                              open_time; \
    switch_flags_t                      flags; \
    logic                               late; \
    crystal_t                           opener; \
    logic [SeqW-1:0]                    last_seq; \
    logic [$clog2((group_max) + 2)-1:0] size; \
    logic [$clog2((group_max) + 2)-1:0] prompt_count; \
    member_t [(group_max)-1:0]          member; \
    logic [$clog2((group_max) + 2)-1:0] delayed_size; \
    logic                               delayed_lost; \
    member_t [(group_max)-1:0]          delayed_member; \
  } name;

`endif
