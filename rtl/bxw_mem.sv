module bxw_mem
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned MshrIdWidth = mshr_id_width(Cfg),
    localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth,
    localparam int unsigned AxiStrbWidth = Cfg.AxiDataWidth / 8
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as data
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // line reads from the mshr
    input  logic                     ar_valid_i,
    input  logic [   AxiIdWidth-1:0] ar_id_i,
    input  logic [LineAddrWidth-1:0] ar_line_i,
    output logic                     ar_ready_o,

    output logic                    r_valid_o,
    output logic [  AxiIdWidth-1:0] r_id_o,
    output logic [AxiDataWidth-1:0] r_data_o,
    output logic [             1:0] r_resp_o,
    output logic                    r_last_o,
    input  logic                    r_ready_i,

    // line write-backs and sector write-throughs from the mshr
    input  logic                      aw_valid_i,
    input  logic [    AxiIdWidth-1:0] aw_id_i,
    input  logic [ LineAddrWidth-1:0] aw_line_i,
    input  logic                      aw_sector_i,
    input  logic [SectorIdxWidth-1:0] aw_sector_index_i,
    output logic                      aw_ready_o,

    input  logic                    w_valid_i,
    input  logic [AxiDataWidth-1:0] w_data_i,
    input  logic [AxiStrbWidth-1:0] w_strb_i,
    input  logic                    w_last_i,
    output logic                    w_ready_o,

    output logic                  b_valid_o,
    output logic [AxiIdWidth-1:0] b_id_o,
    output logic [           1:0] b_resp_o,

    // system-scope atomics from the mshr
    input  logic                            amo_valid_i,
    output logic                            amo_ready_o,
    input  logic      [    MshrIdWidth-1:0] amo_id_i,
    input  logic      [      AddrWidth-1:0] amo_addr_i,
    input  amo_op_e                         amo_op_i,
    input  amo_size_e                       amo_size_i,
    input  logic      [AmoOperandWidth-1:0] amo_operand_i,
    input  logic      [AmoOperandWidth-1:0] amo_compare_i,

    output logic                       amo_done_valid_o,
    output logic [    MshrIdWidth-1:0] amo_done_id_o,
    output logic [AmoOperandWidth-1:0] amo_done_data_o,
    output logic                       amo_done_error_o,

    // status and settings
    input  events_t                          events_i,
    input  logic       [  LineAddrWidth-1:0] error_line_i,
    input  logic                             init_done_i,
    output logic       [                1:0] policy_o,
    output logic       [                5:0] threshold_o,
    output logic       [               31:0] epoch_length_o,
    output logic       [               15:0] budget_o,
    output logic       [               15:0] window_o,
    output logic       [               15:0] low_mark_o,
    output logic                             forced_enable_o[ForcedWindows],
    output line_mode_e                       forced_mode_o  [ForcedWindows],
    output logic       [RegionAddrWidth-1:0] forced_base_o  [ForcedWindows],
    output logic       [                5:0] forced_size_o  [ForcedWindows],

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

  localparam int unsigned SliceDepth = 2;
  localparam int unsigned SliceCountWidth = $clog2(SliceDepth + 1);
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned BeatCountWidth = $clog2(beats_per_line(Cfg));
  localparam logic [7:0] LineBeats = 8'(beats_per_line(Cfg) - 1);
  localparam logic [7:0] SectorBeats = 8'(beats_per_sector(Cfg) - 1);
  localparam logic [2:0] BeatSize = 3'($clog2(AxiStrbWidth));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [AxiIdWidth-1:0] AtomicIdBase = AxiIdWidth'(128);

  typedef struct packed {
    logic [AxiIdWidth-1:0]    id;
    logic [LineAddrWidth-1:0] line;
  } address_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0]  addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [5:0]            atop;
  } write_address_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } write_beat_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } read_beat_t;

  // source of the w beats of one issued write address
  typedef struct packed {
    logic atomic;
    logic sector;
  } write_source_t;

  // no channel takes a transfer until the first cycle out of reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // read address slice
  address_t ar_head;
  logic ar_full;
  logic ar_empty;
  logic ar_push;

  assign ar_ready_o = live_q && !ar_full;
  assign ar_push = ar_valid_i && ar_ready_o;

  // unused count and flag outputs of the slice
  // verilator lint_off PINCONNECTEMPTY
  bxw_fifo #(
      .T    (address_t),
      .Depth(SliceDepth)
  ) u_ar_slice (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (ar_push),
      .data_i       ('{id: ar_id_i, line: ar_line_i}),
      .full_o       (ar_full),
      .pop_i        (axi_arvalid_o && axi_arready_i),
      .data_o       (ar_head),
      .empty_o      (ar_empty),
      .count_o      (),
      .almost_full_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign axi_arvalid_o = !ar_empty;
  assign axi_arid_o = ar_head.id;
  assign axi_araddr_o = {ar_head.line, LineOffsetWidth'(0)};
  assign axi_arlen_o = LineBeats;
  assign axi_arsize_o = BeatSize;
  assign axi_arburst_o = BurstIncr;
  assign axi_arcache_o = CacheModifiable;
  assign axi_arprot_o = 3'b000;

  // read data slice, atomic beats go around it
  read_beat_t r_head;
  logic r_full;
  logic r_empty;
  logic r_atomic;
  logic r_push;
  logic r_pop;
  logic [SliceCountWidth-1:0] r_count;
  logic rready_q;

  // rready is a register loaded with the room that the slice will have, so that no input
  // reaches the port and the fanout of live_q stays off it. An atomic beat therefore waits
  // while the slice is full, like a fill beat. The takes are decoded from live_q and the
  // slice, which rready_q equals, so that the register drives the port alone.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 32'(r_count) + 32'(r_push) - 32'(r_pop) < SliceDepth;
    end
  end

  assign r_atomic = axi_rid_i >= AtomicIdBase;
  assign axi_rready_o = rready_q;
  assign r_push = axi_rvalid_i && live_q && !r_full && !r_atomic;
  assign r_pop = r_valid_o && r_ready_i;

  // verilator lint_off PINCONNECTEMPTY
  bxw_fifo #(
      .T    (read_beat_t),
      .Depth(SliceDepth)
  ) u_r_slice (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (r_push),
      .data_i       ('{id: axi_rid_i, data: axi_rdata_i, resp: axi_rresp_i, last: axi_rlast_i}),
      .full_o       (r_full),
      .pop_i        (r_pop),
      .data_o       (r_head),
      .empty_o      (r_empty),
      .count_o      (r_count),
      .almost_full_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign r_valid_o = !r_empty;
  assign r_id_o = r_head.id;
  assign r_data_o = r_head.data;
  assign r_resp_o = r_head.resp;
  assign r_last_o = r_head.last;

  // atomics
  logic r_atomic_take;
  logic b_atomic;
  logic b_atomic_take;
  logic atomic_aw_valid;
  logic atomic_aw_ready;
  logic [AxiIdWidth-1:0] atomic_aw_id;
  logic [AddrWidth-1:0] atomic_aw_addr;
  logic [2:0] atomic_aw_size;
  logic [1:0] atomic_aw_burst;
  logic [5:0] atomic_aw_atop;
  logic atomic_w_valid;
  logic atomic_w_ready;
  logic [AxiDataWidth-1:0] atomic_w_data;
  logic [AxiStrbWidth-1:0] atomic_w_strb;

  assign r_atomic_take = axi_rvalid_i && live_q && !r_full && r_atomic;
  assign b_atomic = axi_bid_i >= AtomicIdBase;
  assign b_atomic_take = axi_bvalid_i && axi_bready_o && b_atomic;

  bxw_mem_atomic #(
      .Cfg(Cfg)
  ) u_atomic (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (live_q),
      .amo_valid_i     (amo_valid_i),
      .amo_ready_o     (amo_ready_o),
      .amo_id_i        (amo_id_i),
      .amo_addr_i      (amo_addr_i),
      .amo_op_i        (amo_op_i),
      .amo_size_i      (amo_size_i),
      .amo_operand_i   (amo_operand_i),
      .amo_compare_i   (amo_compare_i),
      .aw_valid_o      (atomic_aw_valid),
      .aw_ready_i      (atomic_aw_ready),
      .aw_id_o         (atomic_aw_id),
      .aw_addr_o       (atomic_aw_addr),
      .aw_size_o       (atomic_aw_size),
      .aw_burst_o      (atomic_aw_burst),
      .aw_atop_o       (atomic_aw_atop),
      .w_valid_o       (atomic_w_valid),
      .w_ready_i       (atomic_w_ready),
      .w_data_o        (atomic_w_data),
      .w_strb_o        (atomic_w_strb),
      .r_valid_i       (r_atomic_take),
      .r_id_i          (axi_rid_i),
      .r_data_i        (axi_rdata_i),
      .r_error_i       (axi_rresp_i[1]),
      .b_valid_i       (b_atomic_take),
      .b_id_i          (axi_bid_i),
      .b_error_i       (axi_bresp_i[1]),
      .amo_done_valid_o(amo_done_valid_o),
      .amo_done_id_o   (amo_done_id_o),
      .amo_done_data_o (amo_done_data_o),
      .amo_done_error_o(amo_done_error_o)
  );

  // write address order, the mshr and the atomics take turns
  write_address_t aw_next;
  write_address_t aw_head;
  write_source_t order_next;
  write_source_t order_head;
  logic aw_full;
  logic aw_empty;
  logic aw_push;
  logic aw_space;
  logic mshr_turn;
  logic prefer_mshr_q;
  logic order_full;
  logic order_empty;
  logic order_pop;

  assign aw_space = live_q && !aw_full && !order_full;
  assign mshr_turn = !atomic_aw_valid || prefer_mshr_q;
  assign aw_ready_o = aw_space && mshr_turn;
  assign atomic_aw_ready = aw_space && !(aw_valid_i && mshr_turn);
  assign aw_push = (aw_valid_i && aw_ready_o) || (atomic_aw_valid && atomic_aw_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_mshr_q <= 1'b1;
    end else if (atomic_aw_valid && atomic_aw_ready) begin
      prefer_mshr_q <= 1'b1;
    end else if (aw_valid_i && aw_ready_o && atomic_aw_valid) begin
      prefer_mshr_q <= 1'b0;
    end
  end

  always_comb begin
    if (aw_valid_i && mshr_turn) begin
      aw_next.id = aw_id_i;
      aw_next.size = BeatSize;
      aw_next.burst = BurstIncr;
      aw_next.atop = '0;
      if (aw_sector_i) begin
        aw_next.addr = {aw_line_i, aw_sector_index_i, ByteIdxWidth'(0)};
        aw_next.len  = SectorBeats;
      end else begin
        aw_next.addr = {aw_line_i, LineOffsetWidth'(0)};
        aw_next.len  = LineBeats;
      end
      order_next = '{atomic: 1'b0, sector: aw_sector_i};
    end else begin
      aw_next = '{
          id: atomic_aw_id,
          addr: atomic_aw_addr,
          len: '0,
          size: atomic_aw_size,
          burst: atomic_aw_burst,
          atop: atomic_aw_atop
      };
      order_next = '{atomic: 1'b1, sector: 1'b0};
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  bxw_fifo #(
      .T    (write_address_t),
      .Depth(SliceDepth)
  ) u_aw_slice (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (aw_push),
      .data_i       (aw_next),
      .full_o       (aw_full),
      .pop_i        (axi_awvalid_o && axi_awready_i),
      .data_o       (aw_head),
      .empty_o      (aw_empty),
      .count_o      (),
      .almost_full_o()
  );

  bxw_fifo #(
      .T    (write_source_t),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (aw_push),
      .data_i       (order_next),
      .full_o       (order_full),
      .pop_i        (order_pop),
      .data_o       (order_head),
      .empty_o      (order_empty),
      .count_o      (),
      .almost_full_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign axi_awvalid_o = !aw_empty;
  assign axi_awid_o = aw_head.id;
  assign axi_awaddr_o = aw_head.addr;
  assign axi_awlen_o = aw_head.len;
  assign axi_awsize_o = aw_head.size;
  assign axi_awburst_o = aw_head.burst;
  assign axi_awcache_o = CacheModifiable;
  assign axi_awprot_o = 3'b000;
  assign axi_awatop_o = aw_head.atop;

  // write data in the order of the write addresses
  write_beat_t w_next;
  write_beat_t w_head;
  logic w_full;
  logic w_empty;
  logic w_push;
  logic w_space;
  logic mshr_w_move;
  logic mshr_w_last;
  logic [BeatCountWidth-1:0] beat_q;

  assign w_space = live_q && !order_empty && !w_full;
  assign w_ready_o = w_space && !order_head.atomic;
  assign atomic_w_ready = w_space && order_head.atomic;
  assign mshr_w_move = w_valid_i && w_ready_o;
  assign mshr_w_last = 8'(beat_q) == (order_head.sector ? SectorBeats : LineBeats);
  assign w_push = mshr_w_move || (atomic_w_valid && atomic_w_ready);
  assign order_pop = (mshr_w_move && mshr_w_last) || (atomic_w_valid && atomic_w_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (mshr_w_move) begin
      beat_q <= mshr_w_last ? '0 : beat_q + 1'b1;
    end
  end

  always_comb begin
    if (order_head.atomic) begin
      w_next = '{data: atomic_w_data, strb: atomic_w_strb, last: 1'b1};
    end else begin
      w_next = '{data: w_data_i, strb: w_strb_i, last: mshr_w_last};
    end
  end

  // two-entry w queue whose head is a register, so the w pins leave flops. a pop refills the
  // head from the second entry, or from the incoming beat when the second entry is empty
  write_beat_t w_tail_q;
  logic w_head_valid_q;
  logic w_tail_valid_q;
  logic w_pop;
  logic w_head_load;

  assign w_pop = axi_wvalid_o && axi_wready_i;
  assign w_head_load = !w_head_valid_q || w_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_head_valid_q <= 1'b0;
      w_tail_valid_q <= 1'b0;
    end else if (w_head_load) begin
      w_head_valid_q <= w_tail_valid_q || w_push;
      w_tail_valid_q <= w_tail_valid_q && w_push;
    end else begin
      w_tail_valid_q <= w_tail_valid_q || w_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_head_load) begin
      if (w_tail_valid_q) begin
        w_head <= w_tail_q;
      end else if (w_push) begin
        w_head <= w_next;
      end
    end
    if (w_push && (w_tail_valid_q || !w_head_load)) begin
      w_tail_q <= w_next;
    end
  end

  assign w_full  = w_head_valid_q && w_tail_valid_q;
  assign w_empty = !w_head_valid_q;

  assign axi_wvalid_o = !w_empty;
  assign axi_wdata_o  = w_head.data;
  assign axi_wstrb_o  = w_head.strb;
  assign axi_wlast_o  = w_head.last;

  // write responses are always taken and passed on one cycle later
  logic b_valid_q;
  logic [AxiIdWidth-1:0] b_id_q;
  logic [1:0] b_resp_q;

  assign axi_bready_o = live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi_bvalid_i && axi_bready_o && !b_atomic;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_bvalid_i && axi_bready_o && !b_atomic) begin
      b_id_q   <= axi_bid_i;
      b_resp_q <= axi_bresp_i;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_id_o = b_id_q;
  assign b_resp_o = b_resp_q;

  // register file
  bxw_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_o   (apb_prdata_o),
      .apb_pready_o   (apb_pready_o),
      .apb_pslverr_o  (apb_pslverr_o),
      .irq_o          (irq_o),
      .events_i       (events_i),
      .error_line_i   (error_line_i),
      .init_done_i    (init_done_i),
      .policy_o       (policy_o),
      .threshold_o    (threshold_o),
      .epoch_length_o (epoch_length_o),
      .budget_o       (budget_o),
      .window_o       (window_o),
      .low_mark_o     (low_mark_o),
      .forced_enable_o(forced_enable_o),
      .forced_mode_o  (forced_mode_o),
      .forced_base_o  (forced_base_o),
      .forced_size_o  (forced_size_o)
  );

`ifndef SYNTHESIS
  localparam int unsigned ShadowDepth = 16;
  localparam int unsigned ShadowPointerWidth = $clog2(ShadowDepth);

  // burst lengths in write address order, to check the w bursts at the pins
  logic [7:0] shadow_len_q[ShadowDepth];
  logic [ShadowPointerWidth-1:0] shadow_write_q;
  logic [ShadowPointerWidth-1:0] shadow_read_q;
  logic [ShadowPointerWidth:0] shadow_count_q;
  logic [7:0] w_beat_q;
  logic w_burst_end;

  assign w_burst_end = axi_wvalid_o && axi_wready_i && axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_write_q <= '0;
      shadow_read_q  <= '0;
      shadow_count_q <= '0;
      w_beat_q       <= '0;
    end else begin
      if (aw_push) begin
        shadow_write_q <= shadow_write_q + 1'b1;
      end
      if (w_burst_end) begin
        shadow_read_q <= shadow_read_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + (ShadowPointerWidth + 1)'(aw_push) -
          (ShadowPointerWidth + 1)'(w_burst_end);
      if (axi_wvalid_o && axi_wready_i) begin
        w_beat_q <= axi_wlast_o ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_push) begin
      shadow_len_q[shadow_write_q] <= aw_next.len;
    end
  end

  // axi outputs hold until the handshake
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_arvalid_o && !axi_arready_i |=> axi_arvalid_o && $stable(
      axi_arid_o
  ) && $stable(
      axi_araddr_o
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_awvalid_o && !axi_awready_i |=> axi_awvalid_o && $stable(
      axi_awid_o
  ) && $stable(
      axi_awaddr_o
  ) && $stable(
      axi_awlen_o
  ) && $stable(
      axi_awsize_o
  ) && $stable(
      axi_awburst_o
  ) && $stable(
      axi_awatop_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_wvalid_o && !axi_wready_i |=> axi_wvalid_o && $stable(
      axi_wdata_o
  ) && $stable(
      axi_wstrb_o
  ) && $stable(
      axi_wlast_o
  ));
  a_r_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_id_o
  ) && $stable(
      r_data_o
  ) && $stable(
      r_resp_o
  ) && $stable(
      r_last_o
  ));

  // axi inputs from the memory follow the same rule
  a_r_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_rvalid_i && !axi_rready_o |=> axi_rvalid_i && $stable(
      axi_rid_i
  ) && $stable(
      axi_rdata_i
  ) && $stable(
      axi_rresp_i
  ) && $stable(
      axi_rlast_i
  ));

  // mshr requests follow it too
  a_ar_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(
      ar_id_i
  ) && $stable(
      ar_line_i
  ));
  a_aw_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(
      aw_id_i
  ) && $stable(
      aw_line_i
  ) && $stable(
      aw_sector_i
  ) && $stable(
      aw_sector_index_i
  ));
  a_w_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_i && !w_ready_o |=> w_valid_i && $stable(
      w_data_i
  ) && $stable(
      w_strb_i
  ) && $stable(
      w_last_i
  ));

  // plain writes keep below the atomic ids
  a_aw_in_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_i |-> aw_id_i < AtomicIdBase);

  // the mshr marks the last beat where its write address said
  a_w_in_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_w_move |-> w_last_i == mshr_w_last);

  // w bursts at the pins match the write address lengths in order
  a_w_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_wvalid_o |-> shadow_count_q != '0 &&
      axi_wlast_o == (w_beat_q == shadow_len_q[shadow_read_q]));
  // w queue
  a_w_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> !w_full);
  a_w_tail_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_tail_valid_q |-> w_head_valid_q);
  a_w_refill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_pop && w_tail_valid_q |=> axi_wvalid_o && w_head == $past(w_tail_q));
  a_w_fill_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_head_load && !w_tail_valid_q && w_push |=> axi_wvalid_o && w_head == $past(w_next));
  a_shadow_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(shadow_count_q) <= OrderDepth + SliceDepth);

  // rready is the room in the slice, and every beat taken at the pins goes to exactly one of
  // the slice and the atomics
  a_rready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rready_o == (live_q && !r_full));
  a_r_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (r_push || r_atomic_take) == (axi_rvalid_i && axi_rready_o) && !(r_push && r_atomic_take));

  // an atomic returns one read beat
  a_atomic_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rvalid_i && r_atomic |-> axi_rlast_i);

  // nothing is accepted before the first cycle out of reset
  a_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !live_q |-> !ar_ready_o && !aw_ready_o && !w_ready_o && !amo_ready_o && !axi_rready_o &&
      !axi_bready_o);
`endif

endmodule
