#pragma once

#include "verilated.h"

// the AXI ports of one slice, under the names that the slice harness's memory model drives and
// samples; the system testbench copies them to and from its own top every cycle
class Vbxw_top {
 public:
  CData axi_awvalid_o = 0;
  CData axi_awready_i = 0;
  CData axi_awid_o = 0;
  QData axi_awaddr_o = 0;
  CData axi_awlen_o = 0;
  CData axi_awsize_o = 0;
  CData axi_awburst_o = 0;
  CData axi_awcache_o = 0;
  CData axi_awprot_o = 0;
  CData axi_awatop_o = 0;
  CData axi_wvalid_o = 0;
  CData axi_wready_i = 0;
  VlWide<4> axi_wdata_o{};
  SData axi_wstrb_o = 0;
  CData axi_wlast_o = 0;
  CData axi_bvalid_i = 0;
  CData axi_bready_o = 0;
  CData axi_bid_i = 0;
  CData axi_bresp_i = 0;
  CData axi_arvalid_o = 0;
  CData axi_arready_i = 0;
  CData axi_arid_o = 0;
  QData axi_araddr_o = 0;
  CData axi_arlen_o = 0;
  CData axi_arsize_o = 0;
  CData axi_arburst_o = 0;
  CData axi_arcache_o = 0;
  CData axi_arprot_o = 0;
  CData axi_rvalid_i = 0;
  CData axi_rready_o = 0;
  CData axi_rid_i = 0;
  VlWide<4> axi_rdata_i{};
  CData axi_rresp_i = 0;
  CData axi_rlast_i = 0;
};
