module bxw_system_tb
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter int unsigned NumL1 = 8,
    parameter int unsigned NumSlices = 2,
    localparam int unsigned Links = NumL1 * NumSlices,
    localparam int unsigned AxiWidth = CfgSmall.AxiDataWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // sm side of every l1
    input  logic    sm_req_valid_i[NumL1],
    output logic    sm_req_ready_o[NumL1],
    input  l1_req_t sm_req_i      [NumL1],
    output logic    sm_rsp_valid_o[NumL1],
    input  logic    sm_rsp_ready_i[NumL1],
    output l1_rsp_t sm_rsp_o      [NumL1],

    // slice ports of the l1s, link k * NumSlices + j
    output logic l1_req_valid_o [Links],
    input  logic l1_req_ready_i [Links],
    output req_t l1_req_o       [Links],
    input  logic l1_rsp_valid_i [Links],
    output logic l1_rsp_ready_o [Links],
    input  rsp_t l1_rsp_i       [Links],
    input  logic l1_inv_valid_i [Links],
    input  inv_t l1_inv_i       [Links],
    output logic l1_inv_credit_o[Links],
    output logic l1_ack_valid_o [Links],
    output ack_t l1_ack_o       [Links],

    // sm ports of the slices, link j * NumL1 + k
    input  logic slice_req_valid_i [Links],
    output logic slice_req_ready_o [Links],
    input  req_t slice_req_i       [Links],
    output logic slice_rsp_valid_o [Links],
    input  logic slice_rsp_ready_i [Links],
    output rsp_t slice_rsp_o       [Links],
    output logic slice_inv_valid_o [Links],
    output inv_t slice_inv_o       [Links],
    input  logic slice_inv_credit_i[Links],
    input  logic slice_ack_valid_i [Links],
    input  ack_t slice_ack_i       [Links],

    output logic [EpochWidth-1:0] epoch_o[NumSlices],

    // memory
    output logic                  axi_awvalid_o[NumSlices],
    input  logic                  axi_awready_i[NumSlices],
    output logic [AxiIdWidth-1:0] axi_awid_o   [NumSlices],
    output logic [ AddrWidth-1:0] axi_awaddr_o [NumSlices],
    output logic [           7:0] axi_awlen_o  [NumSlices],
    output logic [           2:0] axi_awsize_o [NumSlices],
    output logic [           1:0] axi_awburst_o[NumSlices],
    output logic [           3:0] axi_awcache_o[NumSlices],
    output logic [           2:0] axi_awprot_o [NumSlices],
    output logic [           5:0] axi_awatop_o [NumSlices],
    output logic                  axi_wvalid_o [NumSlices],
    input  logic                  axi_wready_i [NumSlices],
    output logic [  AxiWidth-1:0] axi_wdata_o  [NumSlices],
    output logic [AxiWidth/8-1:0] axi_wstrb_o  [NumSlices],
    output logic                  axi_wlast_o  [NumSlices],
    input  logic                  axi_bvalid_i [NumSlices],
    output logic                  axi_bready_o [NumSlices],
    input  logic [AxiIdWidth-1:0] axi_bid_i    [NumSlices],
    input  logic [           1:0] axi_bresp_i  [NumSlices],
    output logic                  axi_arvalid_o[NumSlices],
    input  logic                  axi_arready_i[NumSlices],
    output logic [AxiIdWidth-1:0] axi_arid_o   [NumSlices],
    output logic [ AddrWidth-1:0] axi_araddr_o [NumSlices],
    output logic [           7:0] axi_arlen_o  [NumSlices],
    output logic [           2:0] axi_arsize_o [NumSlices],
    output logic [           1:0] axi_arburst_o[NumSlices],
    output logic [           3:0] axi_arcache_o[NumSlices],
    output logic [           2:0] axi_arprot_o [NumSlices],
    input  logic                  axi_rvalid_i [NumSlices],
    output logic                  axi_rready_o [NumSlices],
    input  logic [AxiIdWidth-1:0] axi_rid_i    [NumSlices],
    input  logic [  AxiWidth-1:0] axi_rdata_i  [NumSlices],
    input  logic [           1:0] axi_rresp_i  [NumSlices],
    input  logic                  axi_rlast_i  [NumSlices],

    // configuration
    input  logic        apb_psel_i   [NumSlices],
    input  logic        apb_penable_i[NumSlices],
    input  logic        apb_pwrite_i [NumSlices],
    input  logic [11:0] apb_paddr_i  [NumSlices],
    input  logic [31:0] apb_pwdata_i [NumSlices],
    input  logic [ 3:0] apb_pstrb_i  [NumSlices],
    input  logic [ 2:0] apb_pprot_i  [NumSlices],
    output logic [31:0] apb_prdata_o [NumSlices],
    output logic        apb_pready_o [NumSlices],
    output logic        apb_pslverr_o[NumSlices],
    output logic        irq_o        [NumSlices]
);

  // slices
  for (genvar j = 0; j < NumSlices; j++) begin : g_slice
    logic req_valid [CfgSmall.NumSm];
    logic req_ready [CfgSmall.NumSm];
    req_t req       [CfgSmall.NumSm];
    logic rsp_valid [CfgSmall.NumSm];
    logic rsp_ready [CfgSmall.NumSm];
    rsp_t rsp       [CfgSmall.NumSm];
    logic inv_valid [CfgSmall.NumSm];
    inv_t inv       [CfgSmall.NumSm];
    logic inv_credit[CfgSmall.NumSm];
    logic ack_valid [CfgSmall.NumSm];
    ack_t ack       [CfgSmall.NumSm];

    for (genvar k = 0; k < NumL1; k++) begin : g_port
      assign req_valid[k] = slice_req_valid_i[j*NumL1+k];
      assign req[k] = slice_req_i[j*NumL1+k];
      assign slice_req_ready_o[j*NumL1+k] = req_ready[k];
      assign slice_rsp_valid_o[j*NumL1+k] = rsp_valid[k];
      assign slice_rsp_o[j*NumL1+k] = rsp[k];
      assign rsp_ready[k] = slice_rsp_ready_i[j*NumL1+k];
      assign slice_inv_valid_o[j*NumL1+k] = inv_valid[k];
      assign slice_inv_o[j*NumL1+k] = inv[k];
      assign inv_credit[k] = slice_inv_credit_i[j*NumL1+k];
      assign ack_valid[k] = slice_ack_valid_i[j*NumL1+k];
      assign ack[k] = slice_ack_i[j*NumL1+k];
    end

    bxw_top #(
        .Cfg(CfgSmall)
    ) u_slice (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (req_valid),
        .req_ready_o   (req_ready),
        .req_i         (req),
        .rsp_valid_o   (rsp_valid),
        .rsp_ready_i   (rsp_ready),
        .rsp_o         (rsp),
        .inv_valid_o   (inv_valid),
        .inv_o         (inv),
        .inv_credit_i  (inv_credit),
        .ack_valid_i   (ack_valid),
        .ack_i         (ack),
        .epoch_o       (epoch_o[j]),
        .axi_awvalid_o (axi_awvalid_o[j]),
        .axi_awready_i (axi_awready_i[j]),
        .axi_awid_o    (axi_awid_o[j]),
        .axi_awaddr_o  (axi_awaddr_o[j]),
        .axi_awlen_o   (axi_awlen_o[j]),
        .axi_awsize_o  (axi_awsize_o[j]),
        .axi_awburst_o (axi_awburst_o[j]),
        .axi_awcache_o (axi_awcache_o[j]),
        .axi_awprot_o  (axi_awprot_o[j]),
        .axi_awatop_o  (axi_awatop_o[j]),
        .axi_wvalid_o  (axi_wvalid_o[j]),
        .axi_wready_i  (axi_wready_i[j]),
        .axi_wdata_o   (axi_wdata_o[j]),
        .axi_wstrb_o   (axi_wstrb_o[j]),
        .axi_wlast_o   (axi_wlast_o[j]),
        .axi_bvalid_i  (axi_bvalid_i[j]),
        .axi_bready_o  (axi_bready_o[j]),
        .axi_bid_i     (axi_bid_i[j]),
        .axi_bresp_i   (axi_bresp_i[j]),
        .axi_arvalid_o (axi_arvalid_o[j]),
        .axi_arready_i (axi_arready_i[j]),
        .axi_arid_o    (axi_arid_o[j]),
        .axi_araddr_o  (axi_araddr_o[j]),
        .axi_arlen_o   (axi_arlen_o[j]),
        .axi_arsize_o  (axi_arsize_o[j]),
        .axi_arburst_o (axi_arburst_o[j]),
        .axi_arcache_o (axi_arcache_o[j]),
        .axi_arprot_o  (axi_arprot_o[j]),
        .axi_rvalid_i  (axi_rvalid_i[j]),
        .axi_rready_o  (axi_rready_o[j]),
        .axi_rid_i     (axi_rid_i[j]),
        .axi_rdata_i   (axi_rdata_i[j]),
        .axi_rresp_i   (axi_rresp_i[j]),
        .axi_rlast_i   (axi_rlast_i[j]),
        .apb_psel_i    (apb_psel_i[j]),
        .apb_penable_i (apb_penable_i[j]),
        .apb_pwrite_i  (apb_pwrite_i[j]),
        .apb_paddr_i   (apb_paddr_i[j]),
        .apb_pwdata_i  (apb_pwdata_i[j]),
        .apb_pstrb_i   (apb_pstrb_i[j]),
        .apb_pprot_i   (apb_pprot_i[j]),
        .apb_prdata_o  (apb_prdata_o[j]),
        .apb_pready_o  (apb_pready_o[j]),
        .apb_pslverr_o (apb_pslverr_o[j]),
        .irq_o         (irq_o[j])
    );
  end

  // l1s
  for (genvar k = 0; k < NumL1; k++) begin : g_l1
    logic                  req_valid [NumSlices];
    logic                  req_ready [NumSlices];
    req_t                  req       [NumSlices];
    logic                  rsp_valid [NumSlices];
    logic                  rsp_ready [NumSlices];
    rsp_t                  rsp       [NumSlices];
    logic                  inv_valid [NumSlices];
    inv_t                  inv       [NumSlices];
    logic                  inv_credit[NumSlices];
    logic                  ack_valid [NumSlices];
    ack_t                  ack       [NumSlices];
    logic [EpochWidth-1:0] epoch     [NumSlices];

    for (genvar j = 0; j < NumSlices; j++) begin : g_link
      assign l1_req_valid_o[k*NumSlices+j] = req_valid[j];
      assign l1_req_o[k*NumSlices+j] = req[j];
      assign req_ready[j] = l1_req_ready_i[k*NumSlices+j];
      assign rsp_valid[j] = l1_rsp_valid_i[k*NumSlices+j];
      assign rsp[j] = l1_rsp_i[k*NumSlices+j];
      assign l1_rsp_ready_o[k*NumSlices+j] = rsp_ready[j];
      assign inv_valid[j] = l1_inv_valid_i[k*NumSlices+j];
      assign inv[j] = l1_inv_i[k*NumSlices+j];
      assign l1_inv_credit_o[k*NumSlices+j] = inv_credit[j];
      assign l1_ack_valid_o[k*NumSlices+j] = ack_valid[j];
      assign l1_ack_o[k*NumSlices+j] = ack[j];
      assign epoch[j] = epoch_o[j];
    end

    bxw_l1_top #(
        .Cfg(L1CfgSmall)
    ) u_l1 (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .sm_id_i       (SmIdWidth'(k)),
        .sm_req_valid_i(sm_req_valid_i[k]),
        .sm_req_ready_o(sm_req_ready_o[k]),
        .sm_req_i      (sm_req_i[k]),
        .sm_rsp_valid_o(sm_rsp_valid_o[k]),
        .sm_rsp_ready_i(sm_rsp_ready_i[k]),
        .sm_rsp_o      (sm_rsp_o[k]),
        .req_valid_o   (req_valid),
        .req_ready_i   (req_ready),
        .req_o         (req),
        .rsp_valid_i   (rsp_valid),
        .rsp_ready_o   (rsp_ready),
        .rsp_i         (rsp),
        .inv_valid_i   (inv_valid),
        .inv_i         (inv),
        .inv_credit_o  (inv_credit),
        .ack_valid_o   (ack_valid),
        .ack_o         (ack),
        .epoch_i       (epoch)
    );
  end

endmodule
