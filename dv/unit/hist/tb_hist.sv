module tb_hist
  import fc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // events
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic               in_token_i,
    input  logic               in_epoch_i,
    input  logic               in_delayed_i,
    input  logic               in_to_hist_i,
    input  logic               in_new_frame_i,
    input  logic [ PlaneW-1:0] in_plane_i,
    input  logic [  ViewW-1:0] in_view_i,
    input  logic [RadialW-1:0] in_radial_i,
    input  logic [   TofW-1:0] in_tof_i,

    // settings
    input logic [StrideW-1:0] stride_plane_i [2],
    input logic [StrideW-1:0] stride_view_i  [2],
    input logic [StrideW-1:0] stride_radial_i[2],
    input logic [  AddrW-1:0] prompt_base_i  [2],
    input logic [  AddrW-1:0] delayed_base_i [2],
    input logic [   AgeW-1:0] age_cycles_i,

    // memory
    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [  AxiIdW-1:0] aw_id_o,
    output logic [   AddrW-1:0] aw_addr_o,
    output logic [ AxiLenW-1:0] aw_len_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,
    output logic                w_last_o,
    input  logic                b_valid_i,
    output logic                b_ready_o,
    input  logic [  AxiIdW-1:0] b_id_i,
    input  logic [         1:0] b_resp_i,
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [  AxiIdW-1:0] ar_id_o,
    output logic [   AddrW-1:0] ar_addr_o,
    output logic [ AxiLenW-1:0] ar_len_o,
    input  logic                r_valid_i,
    output logic                r_ready_o,
    input  logic [  AxiIdW-1:0] r_id_i,
    input  logic [AxiDataW-1:0] r_data_i,
    input  logic [         1:0] r_resp_i,
    input  logic                r_last_i,

    // status
    output logic                  released_o,
    output logic                  frame_done_o,
    output logic                  error_valid_o,
    output logic [     AddrW-1:0] error_addr_o,
    output logic [    AxiIdW-1:0] error_id_o,
    output logic [           1:0] error_resp_o,
    output logic                  error_read_o,
    output logic [CountStepW-1:0] count_incr_o,
    output logic [CountStepW-1:0] count_sat_o,
    output logic [     StatW-1:0] lost_amount_o
);

  lor_event_t        item;
  hist_bank_t  [1:0] bank;
  global_cfg_t       cfg;
  axi_addr_t         aw;
  axi_wdata_t        w;
  axi_bresp_t        b;
  axi_addr_t         ar;
  axi_rdata_t        r;
  axi_error_t        error;

  always_comb begin
    item = '0;
    item.kind = in_token_i ? ItemToken : ItemSingle;
    item.epoch = in_epoch_i;
    item.delayed = in_delayed_i;
    item.to_hist = in_to_hist_i;
    item.to_list = 1'b1;
    item.flags.new_frame = in_new_frame_i;
    item.plane = in_plane_i;
    item.view = in_view_i;
    item.radial = in_radial_i;
    item.tof = in_tof_i;
    item.crystal_a = 15'h1234;
    for (int epoch = 0; epoch < 2; epoch++) begin
      bank[epoch] = '0;
      bank[epoch].stride_plane = stride_plane_i[epoch];
      bank[epoch].stride_view = stride_view_i[epoch];
      bank[epoch].stride_radial = stride_radial_i[epoch];
      bank[epoch].hist_prompt_base = prompt_base_i[epoch];
      bank[epoch].hist_delayed_base = delayed_base_i[epoch];
    end
    cfg = '0;
    cfg.hist_age_cycles = age_cycles_i;
    cfg.flush_cycles = '1;
  end

  assign b = '{id: b_id_i, resp: b_resp_i};
  assign r = '{id: r_id_i, data: r_data_i, resp: r_resp_i, last: r_last_i};

  fc_hist u_hist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_i         (item),
      .in_ready_o   (in_ready_o),
      .bank_i       (bank),
      .cfg_i        (cfg),
      .aw_valid_o   (aw_valid_o),
      .aw_o         (aw),
      .aw_ready_i   (aw_ready_i),
      .w_valid_o    (w_valid_o),
      .w_o          (w),
      .w_ready_i    (w_ready_i),
      .b_valid_i    (b_valid_i),
      .b_i          (b),
      .b_ready_o    (b_ready_o),
      .ar_valid_o   (ar_valid_o),
      .ar_o         (ar),
      .ar_ready_i   (ar_ready_i),
      .r_valid_i    (r_valid_i),
      .r_i          (r),
      .r_ready_o    (r_ready_o),
      .released_o   (released_o),
      .frame_done_o (frame_done_o),
      .error_o      (error),
      .count_incr_o (count_incr_o),
      .count_sat_o  (count_sat_o),
      .lost_amount_o(lost_amount_o)
  );

  assign aw_id_o = aw.id;
  assign aw_addr_o = aw.addr;
  assign aw_len_o = aw.len;
  assign w_data_o = w.data;
  assign w_strb_o = w.strb;
  assign w_last_o = w.last;
  assign ar_id_o = ar.id;
  assign ar_addr_o = ar.addr;
  assign ar_len_o = ar.len;
  assign error_valid_o = error.valid;
  assign error_addr_o = error.addr;
  assign error_id_o = error.id;
  assign error_resp_o = error.resp;
  assign error_read_o = error.read;

endmodule
