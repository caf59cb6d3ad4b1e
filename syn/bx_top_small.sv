// Four-link build

module bx_top_small
  import bx_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  bx_link_req_t [BX_CFG_SMALL.links-1:0] link_req_i,
    output bx_link_rsp_t [BX_CFG_SMALL.links-1:0] link_rsp_o,
    input  bx_lite_req_t                          lite_req_i,
    output bx_lite_rsp_t                          lite_rsp_o,
    output logic                                  irq_o,
    output bx_axi_req_t                           hist_req_o,
    input  bx_axi_rsp_t                           hist_rsp_i,
    output bx_axi_req_t                           lmode_req_o,
    input  bx_axi_rsp_t                           lmode_rsp_i,
    input  logic         [                   3:0] gate_i,
    input  bx_time_t                              timebase_i
);

  bx_top #(
      .CFG(BX_CFG_SMALL)
  ) u_top (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_req_i (link_req_i),
      .link_rsp_o (link_rsp_o),
      .lite_req_i (lite_req_i),
      .lite_rsp_o (lite_rsp_o),
      .irq_o      (irq_o),
      .hist_req_o (hist_req_o),
      .hist_rsp_i (hist_rsp_i),
      .lmode_req_o(lmode_req_o),
      .lmode_rsp_i(lmode_rsp_i),
      .gate_i     (gate_i),
      .timebase_i (timebase_i)
  );

endmodule
