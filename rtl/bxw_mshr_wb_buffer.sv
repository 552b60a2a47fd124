module bxw_mshr_wb_buffer
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    localparam int unsigned WbLines = Cfg.WbLines,
    localparam int unsigned WbIdWidth = $clog2(Cfg.WbLines),
    localparam int unsigned TrackerIdWidth = $clog2(Cfg.Trackers),
    localparam int unsigned CountWidth = $clog2(Cfg.WbLines + 1),
    localparam int unsigned AxiDataWidth = Cfg.AxiDataWidth,
    localparam int unsigned AxiStrbWidth = Cfg.AxiDataWidth / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // allocation at t3
    input logic                      alloc_valid_i,
    input logic [     WbIdWidth-1:0] alloc_wb_i,
    input logic [TrackerIdWidth-1:0] alloc_tracker_i,
    input logic [ LineAddrWidth-1:0] alloc_line_i,
    input logic                      alloc_through_i,
    input logic [SectorIdxWidth-1:0] alloc_sector_i,
    input logic [   SectorBytes-1:0] alloc_strobe_i,

    // victim readout
    input  logic                      wb_write_valid_i,
    input  wb_write_t                 wb_write_i,
    output logic                      wb_write_ready_o,
    input  logic                      readout_done_valid_i,
    input  logic      [WbIdWidth-1:0] readout_done_wb_i,

    // same-line order check against the tracker
    output logic [ LineAddrWidth-1:0] check_line_o,
    output logic [TrackerIdWidth-1:0] check_tracker_o,
    input  logic                      check_blocked_i,
    output logic                      issue_valid_o,
    output logic [TrackerIdWidth-1:0] issue_tracker_o,

    // axi write address and data
    output logic                      aw_valid_o,
    input  logic                      aw_ready_i,
    output logic [    AxiIdWidth-1:0] aw_id_o,
    output logic [ LineAddrWidth-1:0] aw_line_o,
    output logic                      aw_sector_o,
    output logic [SectorIdxWidth-1:0] aw_sector_index_o,
    output logic                      w_valid_o,
    input  logic                      w_ready_i,
    output logic [  AxiDataWidth-1:0] w_data_o,
    output logic [  AxiStrbWidth-1:0] w_strb_o,
    output logic                      w_last_o,

    output logic                 ok_o,
    output logic [WbIdWidth-1:0] index_o,
    output logic                 offered_o,
    output logic                 freed_o,
    output logic                 writeback_o
);

  localparam int unsigned BeatsPerSector = beats_per_sector(Cfg);
  localparam int unsigned HalfWidth = (BeatsPerSector > 1) ? $clog2(BeatsPerSector) : 1;
  localparam int unsigned WDepth = 4;
  localparam int unsigned WCreditWidth = $clog2(WDepth + 1);
  localparam int unsigned AwDepth = 2;

  typedef struct packed {
    logic [TrackerIdWidth-1:0] tracker;
    logic [LineAddrWidth-1:0]  line;
    logic                      sector;
    logic [SectorIdxWidth-1:0] sector_index;
  } aw_entry_t;

  typedef struct packed {
    logic [WbIdWidth-1:0]   wb;
    logic [SectorBytes-1:0] strobe;
    logic                   last;
    logic [SectorBits-1:0]  data;
  } w_entry_t;

  // entry table
  logic      [     TrackerIdWidth-1:0] tracker_q         [WbLines];
  logic      [      LineAddrWidth-1:0] line_q            [WbLines];
  logic      [            Sectors-1:0] dirty_q           [WbLines];
  logic      [            WbLines-1:0] pending_q;
  logic      [            WbLines-1:0] through_q;
  logic      [     SectorIdxWidth-1:0] sector_q          [WbLines];
  logic      [        SectorBytes-1:0] strobe_q          [WbLines];
  logic      [         CountWidth-1:0] free_count;

  // drain queue and check
  logic                                queue_empty;
  logic                                queue_full;
  logic                                queue_almost_full;
  logic      [          WbIdWidth-1:0] queue_head;
  logic      [         CountWidth-1:0] queue_count;
  logic                                check_ok_q;
  logic                                start;

  // drain engine
  logic                                active_q;
  logic      [          WbIdWidth-1:0] drain_wb_q;
  logic      [     SectorIdxWidth-1:0] drain_sector_q;
  logic                                drain_step;
  logic                                drain_dirty;
  logic                                drain_final;
  logic                                read_valid_q;
  logic                                read_dirty_q;
  logic      [        SectorBytes-1:0] read_strobe_q;
  logic                                read_last_q;
  logic      [          WbIdWidth-1:0] read_wb_q;
  logic      [     SectorIdxWidth-1:0] read_sector_q;
  logic      [       WCreditWidth-1:0] w_credit_q;

  // banks
  logic      [         SectorBits-1:0] bank_rdata        [Sectors];
  logic                                write_go;

  // outputs
  aw_entry_t                           aw_push_entry;
  logic                                aw_full;
  logic                                aw_empty;
  logic                                aw_almost_full;
  aw_entry_t                           aw_head;
  logic      [$clog2(AwDepth + 1)-1:0] aw_count;
  logic                                w_full;
  logic                                w_empty;
  logic                                w_almost_full;
  logic                                w_push;
  logic                                w_pop;
  w_entry_t                            w_push_entry;
  w_entry_t                            w_head;
  logic      [       WCreditWidth-1:0] w_count;
  logic      [          HalfWidth-1:0] half_q;
  logic                                half_last;
  logic                                w_done;

  // entry table
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      tracker_q[alloc_wb_i] <= alloc_tracker_i;
      line_q[alloc_wb_i]    <= alloc_line_i;
      sector_q[alloc_wb_i]  <= alloc_sector_i;
      strobe_q[alloc_wb_i]  <= alloc_strobe_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < WbLines; w++) begin
        dirty_q[w] <= '0;
      end
      pending_q <= '0;
      through_q <= '0;
    end else begin
      if (alloc_valid_i) begin
        dirty_q[alloc_wb_i]   <= '0;
        pending_q[alloc_wb_i] <= 1'b1;
        through_q[alloc_wb_i] <= alloc_through_i;
      end
      if (wb_write_valid_i && wb_write_ready_o) begin
        dirty_q[wb_write_i.wb[WbIdWidth-1:0]][wb_write_i.sector] <= 1'b1;
      end
      if (w_done) begin
        pending_q[w_head.wb] <= 1'b0;
      end
    end
  end

  // drain queue in readout order
  bxw_fifo #(
      .T         (logic [WbIdWidth-1:0]),
      .Depth     (WbLines),
      .AlmostFull(WbLines)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (readout_done_valid_i),
      .data_i       (readout_done_wb_i),
      .full_o       (queue_full),
      .pop_i        (start),
      .data_o       (queue_head),
      .empty_o      (queue_empty),
      .count_o      (queue_count),
      .almost_full_o(queue_almost_full)
  );

  // same-line check on the queue head, registered before the drain starts
  assign check_line_o    = line_q[queue_head];
  assign check_tracker_o = tracker_q[queue_head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_ok_q <= 1'b0;
    end else begin
      check_ok_q <= !queue_empty && !check_blocked_i && !start;
    end
  end

  // the check only clears over time, since only this drain makes entries wait for b
  assign start = check_ok_q && (!active_q || drain_final) && !aw_full;

  assign issue_valid_o = start;
  assign issue_tracker_o = aw_push_entry.tracker;

  // sector reads, one per cycle while w credits last; a write-through reads its one sector
  assign drain_step = active_q && w_credit_q != '0;
  assign drain_dirty = dirty_q[drain_wb_q][drain_sector_q];
  assign drain_final = drain_step &&
      (through_q[drain_wb_q] || drain_sector_q == SectorIdxWidth'(Sectors - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      drain_wb_q     <= '0;
      drain_sector_q <= '0;
      read_valid_q   <= 1'b0;
      read_dirty_q   <= 1'b0;
      read_last_q    <= 1'b0;
      read_wb_q      <= '0;
      read_sector_q  <= '0;
      w_credit_q     <= WCreditWidth'(WDepth);
    end else begin
      if (start) begin
        active_q       <= 1'b1;
        drain_wb_q     <= queue_head;
        drain_sector_q <= through_q[queue_head] ? sector_q[queue_head] : '0;
      end else if (drain_final) begin
        active_q <= 1'b0;
      end else if (drain_step) begin
        drain_sector_q <= drain_sector_q + 1'b1;
      end
      read_valid_q  <= drain_step;
      read_dirty_q  <= drain_dirty;
      read_strobe_q <= through_q[drain_wb_q] ? strobe_q[drain_wb_q] : {SectorBytes{drain_dirty}};
      read_last_q   <= drain_final;
      read_wb_q     <= drain_wb_q;
      read_sector_q <= drain_sector_q;
      w_credit_q    <= w_credit_q - WCreditWidth'(drain_step) + WCreditWidth'(w_pop);
    end
  end

  // banks, one per sector; the drain read wins and the readout write waits
  assign write_go         = wb_write_valid_i && wb_write_ready_o;
  assign wb_write_ready_o = !(drain_step && drain_dirty && drain_sector_q == wb_write_i.sector);

  for (genvar s = 0; s < Sectors; s++) begin : gen_bank
    logic                 read_here;
    logic                 write_here;
    logic [WbIdWidth-1:0] address;

    assign read_here  = drain_step && drain_dirty && drain_sector_q == SectorIdxWidth'(s);
    assign write_here = write_go && wb_write_i.sector == SectorIdxWidth'(s);
    assign address    = read_here ? drain_wb_q : wb_write_i.wb[WbIdWidth-1:0];

    bxw_ram_1rw #(
        .Depth(WbLines),
        .Width(SectorBits),
        .Lanes(1)
    ) u_bank (
        .clk_i    (clk_i),
        .req_i    (read_here || write_here),
        .we_i     (!read_here),
        .lane_we_i(1'b1),
        .addr_i   (address),
        .wdata_i  (wb_write_i.data),
        .rdata_o  (bank_rdata[s])
    );
  end

  // w beats
  assign w_push              = read_valid_q;
  assign w_push_entry.wb     = read_wb_q;
  assign w_push_entry.strobe = read_strobe_q;
  assign w_push_entry.last   = read_last_q;
  assign w_push_entry.data   = read_dirty_q ? bank_rdata[read_sector_q] : '0;

  bxw_fifo #(
      .T         (w_entry_t),
      .Depth     (WDepth),
      .AlmostFull(WDepth)
  ) u_w (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (w_push),
      .data_i       (w_push_entry),
      .full_o       (w_full),
      .pop_i        (w_pop),
      .data_o       (w_head),
      .empty_o      (w_empty),
      .count_o      (w_count),
      .almost_full_o(w_almost_full)
  );

  // a sector leaves as one beat, or as two halves on the narrow bus
  if (BeatsPerSector > 1) begin : gen_halves
    assign half_last = half_q == HalfWidth'(BeatsPerSector - 1);
    assign w_data_o  = w_head.data[half_q*AxiDataWidth+:AxiDataWidth];
    assign w_strb_o  = w_head.strobe[half_q*AxiStrbWidth+:AxiStrbWidth];
  end else begin : gen_whole
    assign half_last = 1'b1;
    assign w_data_o  = w_head.data[AxiDataWidth-1:0];
    assign w_strb_o  = w_head.strobe[AxiStrbWidth-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= '0;
    end else if (w_valid_o && w_ready_i) begin
      half_q <= half_last ? '0 : half_q + 1'b1;
    end
  end

  assign w_valid_o                  = !w_empty;
  assign w_last_o                   = w_head.last && half_last;
  assign w_pop                      = w_valid_o && w_ready_i && half_last;
  assign w_done                     = w_pop && w_head.last;

  // write addresses
  assign aw_push_entry.tracker      = tracker_q[queue_head];
  assign aw_push_entry.line         = line_q[queue_head];
  assign aw_push_entry.sector       = through_q[queue_head];
  assign aw_push_entry.sector_index = sector_q[queue_head];

  bxw_fifo #(
      .T         (aw_entry_t),
      .Depth     (AwDepth),
      .AlmostFull(AwDepth)
  ) u_aw (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (start),
      .data_i       (aw_push_entry),
      .full_o       (aw_full),
      .pop_i        (aw_valid_o && aw_ready_i),
      .data_o       (aw_head),
      .empty_o      (aw_empty),
      .count_o      (aw_count),
      .almost_full_o(aw_almost_full)
  );

  assign aw_valid_o = !aw_empty;
  assign aw_id_o    = AxiIdWidth'(aw_head.tracker);
  assign aw_line_o  = aw_head.line;
  assign aw_sector_o = aw_head.sector;
  assign aw_sector_index_o = aw_head.sector_index;

  // free list, an entry returns after its last w beat
  bxw_mshr_free_list #(
      .Cfg    (Cfg),
      .Entries(WbLines)
  ) u_free (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (alloc_valid_i),
      .release_i      (w_done),
      .release_index_i(w_head.wb),
      .ok_o           (ok_o),
      .index_o        (index_o),
      .offered_o      (offered_o),
      .count_o        (free_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_o     <= 1'b0;
      writeback_o <= 1'b0;
    end else begin
      freed_o     <= w_done;
      writeback_o <= aw_valid_o && aw_ready_i && !aw_head.sector;
    end
  end

`ifndef SYNTHESIS
  a_alloc_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> offered_o && alloc_wb_i == index_o && !pending_q[alloc_wb_i]);
  a_write_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_write_valid_i |-> pending_q[wb_write_i.wb[WbIdWidth-1:0]] &&
      MaxWbIdWidth'(wb_write_i.wb[WbIdWidth-1:0]) == wb_write_i.wb);
  a_write_not_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_write_valid_i && alloc_valid_i |-> wb_write_i.wb[WbIdWidth-1:0] != alloc_wb_i);
  a_readout_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) readout_done_valid_i |-> pending_q[readout_done_wb_i]);
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) readout_done_valid_i |-> !queue_full);
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_almost_full |-> queue_count == CountWidth'(WbLines));
  a_w_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> !w_full && !w_almost_full);
  a_w_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(w_credit_q) + int'(w_count) + int'(read_valid_q) == WDepth);
  a_aw_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_almost_full |-> int'(aw_count) == AwDepth);
  a_count_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      pending_q
  ) + int'(free_count) == WbLines);
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_id_o
  ) && $stable(
      aw_line_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_data_o
  ) && $stable(
      w_strb_o
  ) && $stable(
      w_last_o
  ));
`endif

endmodule
