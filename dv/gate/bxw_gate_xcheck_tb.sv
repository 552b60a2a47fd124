`timescale 1ps / 1ps

module bxw_gate_xcheck_tb;
  import bxw_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned NumSm = Cfg.NumSm;
  localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth;
  localparam int unsigned HalfPeriod = 1600;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 64;

  logic clk_i;
  logic rst_ni;

  logic req_valid_i[NumSm];
  logic req_ready_o[NumSm];
  req_t req_i[NumSm];
  logic rsp_valid_o[NumSm];
  logic rsp_ready_i[NumSm];
  rsp_t rsp_o[NumSm];
  logic inv_valid_o[NumSm];
  inv_t inv_o[NumSm];
  logic inv_credit_i[NumSm];
  logic ack_valid_i[NumSm];
  ack_t ack_i[NumSm];
  logic [EpochWidth-1:0] epoch_o;

  logic axi_awvalid_o;
  logic axi_awready_i;
  logic [AxiIdWidth-1:0] axi_awid_o;
  logic [AddrWidth-1:0] axi_awaddr_o;
  logic [7:0] axi_awlen_o;
  logic [2:0] axi_awsize_o;
  logic [1:0] axi_awburst_o;
  logic [3:0] axi_awcache_o;
  logic [2:0] axi_awprot_o;
  logic [5:0] axi_awatop_o;
  logic axi_wvalid_o;
  logic axi_wready_i;
  logic [AxiDataWidth-1:0] axi_wdata_o;
  logic [AxiDataWidth/8-1:0] axi_wstrb_o;
  logic axi_wlast_o;
  logic axi_bvalid_i;
  logic axi_bready_o;
  logic [AxiIdWidth-1:0] axi_bid_i;
  logic [1:0] axi_bresp_i;
  logic axi_arvalid_o;
  logic axi_arready_i;
  logic [AxiIdWidth-1:0] axi_arid_o;
  logic [AddrWidth-1:0] axi_araddr_o;
  logic [7:0] axi_arlen_o;
  logic [2:0] axi_arsize_o;
  logic [1:0] axi_arburst_o;
  logic [3:0] axi_arcache_o;
  logic [2:0] axi_arprot_o;
  logic axi_rvalid_i;
  logic axi_rready_o;
  logic [AxiIdWidth-1:0] axi_rid_i;
  logic [AxiDataWidth-1:0] axi_rdata_i;
  logic [1:0] axi_rresp_i;
  logic axi_rlast_i;

  logic apb_psel_i;
  logic apb_penable_i;
  logic apb_pwrite_i;
  logic [ApbAddrWidth-1:0] apb_paddr_i;
  logic [31:0] apb_pwdata_i;
  logic [3:0] apb_pstrb_i;
  logic [2:0] apb_pprot_i;
  logic [31:0] apb_prdata_o;
  logic apb_pready_o;
  logic apb_pslverr_o;
  logic irq_o;

  int unsigned failures;

  bxw_top dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_ready_i  (rsp_ready_i),
      .rsp_o        (rsp_o),
      .inv_valid_o  (inv_valid_o),
      .inv_o        (inv_o),
      .inv_credit_i (inv_credit_i),
      .ack_valid_i  (ack_valid_i),
      .ack_i        (ack_i),
      .epoch_o      (epoch_o),
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_awid_o   (axi_awid_o),
      .axi_awaddr_o (axi_awaddr_o),
      .axi_awlen_o  (axi_awlen_o),
      .axi_awsize_o (axi_awsize_o),
      .axi_awburst_o(axi_awburst_o),
      .axi_awcache_o(axi_awcache_o),
      .axi_awprot_o (axi_awprot_o),
      .axi_awatop_o (axi_awatop_o),
      .axi_wvalid_o (axi_wvalid_o),
      .axi_wready_i (axi_wready_i),
      .axi_wdata_o  (axi_wdata_o),
      .axi_wstrb_o  (axi_wstrb_o),
      .axi_wlast_o  (axi_wlast_o),
      .axi_bvalid_i (axi_bvalid_i),
      .axi_bready_o (axi_bready_o),
      .axi_bid_i    (axi_bid_i),
      .axi_bresp_i  (axi_bresp_i),
      .axi_arvalid_o(axi_arvalid_o),
      .axi_arready_i(axi_arready_i),
      .axi_arid_o   (axi_arid_o),
      .axi_araddr_o (axi_araddr_o),
      .axi_arlen_o  (axi_arlen_o),
      .axi_arsize_o (axi_arsize_o),
      .axi_arburst_o(axi_arburst_o),
      .axi_arcache_o(axi_arcache_o),
      .axi_arprot_o (axi_arprot_o),
      .axi_rvalid_i (axi_rvalid_i),
      .axi_rready_o (axi_rready_o),
      .axi_rid_i    (axi_rid_i),
      .axi_rdata_i  (axi_rdata_i),
      .axi_rresp_i  (axi_rresp_i),
      .axi_rlast_i  (axi_rlast_i),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_pstrb_i  (apb_pstrb_i),
      .apb_pprot_i  (apb_pprot_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .irq_o        (irq_o)
  );

  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  function automatic void expect_known(string name, logic value, int unsigned cycle);
    if ($isunknown(value)) begin
      failures++;
      $error("cycle %0d after reset: %s is unknown", cycle, name);
    end
  endfunction

  // control outputs of every port
  task automatic check_controls(int unsigned cycle);
    for (int unsigned sm = 0; sm < NumSm; sm++) begin
      expect_known($sformatf("req_ready_o[%0d]", sm), req_ready_o[sm], cycle);
      expect_known($sformatf("rsp_valid_o[%0d]", sm), rsp_valid_o[sm], cycle);
      expect_known($sformatf("inv_valid_o[%0d]", sm), inv_valid_o[sm], cycle);
    end
    expect_known("axi_awvalid_o", axi_awvalid_o, cycle);
    expect_known("axi_wvalid_o", axi_wvalid_o, cycle);
    expect_known("axi_bready_o", axi_bready_o, cycle);
    expect_known("axi_arvalid_o", axi_arvalid_o, cycle);
    expect_known("axi_rready_o", axi_rready_o, cycle);
    expect_known("apb_pready_o", apb_pready_o, cycle);
    expect_known("apb_pslverr_o", apb_pslverr_o, cycle);
    expect_known("irq_o", irq_o, cycle);
  endtask

  // handshake inputs idle and every payload left unknown
  initial begin
    failures = 0;
    rst_ni   = 1'b0;
    for (int unsigned sm = 0; sm < NumSm; sm++) begin
      req_valid_i[sm]  = 1'b0;
      req_i[sm]        = 'x;
      rsp_ready_i[sm]  = 1'b0;
      inv_credit_i[sm] = 1'b0;
      ack_valid_i[sm]  = 1'b0;
      ack_i[sm]        = 'x;
    end
    axi_awready_i = 1'b0;
    axi_wready_i  = 1'b0;
    axi_bvalid_i  = 1'b0;
    axi_bid_i     = 'x;
    axi_bresp_i   = 'x;
    axi_arready_i = 1'b0;
    axi_rvalid_i  = 1'b0;
    axi_rid_i     = 'x;
    axi_rdata_i   = 'x;
    axi_rresp_i   = 'x;
    axi_rlast_i   = 'x;
    apb_psel_i    = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i  = 'x;
    apb_paddr_i   = 'x;
    apb_pwdata_i  = 'x;
    apb_pstrb_i   = 'x;
    apb_pprot_i   = 'x;

    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk_i);
      check_controls(cycle);
    end

    if (failures != 0) begin
      $fatal(1, "x check: %0d unknown control outputs after reset", failures);
    end
    $display("PASS: x check, every control output known for %0d cycles after reset", CheckCycles);
    $finish;
  end

endmodule
