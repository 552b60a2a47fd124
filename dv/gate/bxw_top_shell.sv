module bxw_top
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter type inv_t = bxw_pkg::inv_t,
    parameter type ack_t = bxw_pkg::ack_t,
    localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth,
    localparam int unsigned AxiStrbWidth = Cfg.AxiDataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // sm requests
    input  logic req_valid_i[Cfg.NumSm],
    output logic req_ready_o[Cfg.NumSm],
    input  req_t req_i      [Cfg.NumSm],

    // sm responses
    output logic rsp_valid_o[Cfg.NumSm],
    input  logic rsp_ready_i[Cfg.NumSm],
    output rsp_t rsp_o      [Cfg.NumSm],

    // invalidations and acknowledges
    output logic                  inv_valid_o [Cfg.NumSm],
    output inv_t                  inv_o       [Cfg.NumSm],
    input  logic                  inv_credit_i[Cfg.NumSm],
    input  logic                  ack_valid_i [Cfg.NumSm],
    input  ack_t                  ack_i       [Cfg.NumSm],
    output logic [EpochWidth-1:0] epoch_o,

    // axi write address
    output logic                  axi_awvalid_o,
    input  logic                  axi_awready_i,
    output logic [AxiIdWidth-1:0] axi_awid_o,
    output logic [ AddrWidth-1:0] axi_awaddr_o,
    output logic [           7:0] axi_awlen_o,
    output logic [           2:0] axi_awsize_o,
    output logic [           1:0] axi_awburst_o,
    output logic [           3:0] axi_awcache_o,
    output logic [           2:0] axi_awprot_o,
    output logic [           5:0] axi_awatop_o,

    // axi write data
    output logic                    axi_wvalid_o,
    input  logic                    axi_wready_i,
    output logic [AxiDataWidth-1:0] axi_wdata_o,
    output logic [AxiStrbWidth-1:0] axi_wstrb_o,
    output logic                    axi_wlast_o,

    // axi write response
    input  logic                  axi_bvalid_i,
    output logic                  axi_bready_o,
    input  logic [AxiIdWidth-1:0] axi_bid_i,
    input  logic [           1:0] axi_bresp_i,

    // axi read address
    output logic                  axi_arvalid_o,
    input  logic                  axi_arready_i,
    output logic [AxiIdWidth-1:0] axi_arid_o,
    output logic [ AddrWidth-1:0] axi_araddr_o,
    output logic [           7:0] axi_arlen_o,
    output logic [           2:0] axi_arsize_o,
    output logic [           1:0] axi_arburst_o,
    output logic [           3:0] axi_arcache_o,
    output logic [           2:0] axi_arprot_o,

    // axi read data
    input  logic                    axi_rvalid_i,
    output logic                    axi_rready_o,
    input  logic [  AxiIdWidth-1:0] axi_rid_i,
    input  logic [AxiDataWidth-1:0] axi_rdata_i,
    input  logic [             1:0] axi_rresp_i,
    input  logic                    axi_rlast_i,

    // apb4 configuration
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [            31:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [            31:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  localparam int unsigned NumSm = Cfg.NumSm;

  // the netlist packs each per-SM port with SM 0 in the top bits
  logic [NumSm-1:0] req_valid_flat;
  logic [NumSm-1:0] req_ready_flat;
  logic [NumSm*$bits(req_t)-1:0] req_flat;
  logic [NumSm-1:0] rsp_valid_flat;
  logic [NumSm-1:0] rsp_ready_flat;
  logic [NumSm*$bits(rsp_t)-1:0] rsp_flat;
  logic [NumSm-1:0] inv_valid_flat;
  logic [NumSm*$bits(inv_t)-1:0] inv_flat;
  logic [NumSm-1:0] inv_credit_flat;
  logic [NumSm-1:0] ack_valid_flat;
  logic [NumSm*$bits(ack_t)-1:0] ack_flat;

  for (genvar sm = 0; sm < NumSm; sm++) begin : gen_sm
    localparam int unsigned Slot = NumSm - 1 - sm;

    assign req_valid_flat[Slot] = req_valid_i[sm];
    assign req_ready_o[sm] = req_ready_flat[Slot];
    assign req_flat[Slot*$bits(req_t)+:$bits(req_t)] = req_i[sm];
    assign rsp_valid_o[sm] = rsp_valid_flat[Slot];
    assign rsp_ready_flat[Slot] = rsp_ready_i[sm];
    assign rsp_o[sm] = rsp_flat[Slot*$bits(rsp_t)+:$bits(rsp_t)];
    assign inv_valid_o[sm] = inv_valid_flat[Slot];
    assign inv_o[sm] = inv_flat[Slot*$bits(inv_t)+:$bits(inv_t)];
    assign inv_credit_flat[Slot] = inv_credit_i[sm];
    assign ack_valid_flat[Slot] = ack_valid_i[sm];
    assign ack_flat[Slot*$bits(ack_t)+:$bits(ack_t)] = ack_i[sm];
  end

  bxw_top_gates u_gates (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_flat),
      .req_ready_o(req_ready_flat),
      .req_i(req_flat),
      .rsp_valid_o(rsp_valid_flat),
      .rsp_ready_i(rsp_ready_flat),
      .rsp_o(rsp_flat),
      .inv_valid_o(inv_valid_flat),
      .inv_o(inv_flat),
      .inv_credit_i(inv_credit_flat),
      .ack_valid_i(ack_valid_flat),
      .ack_i(ack_flat),
      .epoch_o(epoch_o),
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_awid_o(axi_awid_o),
      .axi_awaddr_o(axi_awaddr_o),
      .axi_awlen_o(axi_awlen_o),
      .axi_awsize_o(axi_awsize_o),
      .axi_awburst_o(axi_awburst_o),
      .axi_awcache_o(axi_awcache_o),
      .axi_awprot_o(axi_awprot_o),
      .axi_awatop_o(axi_awatop_o),
      .axi_wvalid_o(axi_wvalid_o),
      .axi_wready_i(axi_wready_i),
      .axi_wdata_o(axi_wdata_o),
      .axi_wstrb_o(axi_wstrb_o),
      .axi_wlast_o(axi_wlast_o),
      .axi_bvalid_i(axi_bvalid_i),
      .axi_bready_o(axi_bready_o),
      .axi_bid_i(axi_bid_i),
      .axi_bresp_i(axi_bresp_i),
      .axi_arvalid_o(axi_arvalid_o),
      .axi_arready_i(axi_arready_i),
      .axi_arid_o(axi_arid_o),
      .axi_araddr_o(axi_araddr_o),
      .axi_arlen_o(axi_arlen_o),
      .axi_arsize_o(axi_arsize_o),
      .axi_arburst_o(axi_arburst_o),
      .axi_arcache_o(axi_arcache_o),
      .axi_arprot_o(axi_arprot_o),
      .axi_rvalid_i(axi_rvalid_i),
      .axi_rready_o(axi_rready_o),
      .axi_rid_i(axi_rid_i),
      .axi_rdata_i(axi_rdata_i),
      .axi_rresp_i(axi_rresp_i),
      .axi_rlast_i(axi_rlast_i),
      .apb_psel_i(apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i(apb_pwrite_i),
      .apb_paddr_i(apb_paddr_i),
      .apb_pwdata_i(apb_pwdata_i),
      .apb_pstrb_i(apb_pstrb_i),
      .apb_pprot_i(apb_pprot_i),
      .apb_prdata_o(apb_prdata_o),
      .apb_pready_o(apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .irq_o(irq_o)
  );

endmodule
