module bxw_data_bank
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter int unsigned Bank = 0,
    parameter int unsigned QueueDepth = 2,
    parameter int unsigned RspDepth = 3,
    parameter int unsigned WbDepth = 2,
    localparam int unsigned FrameWidth = set_width(Cfg) + way_width(Cfg),
    localparam int unsigned Lanes = SectorBits / Cfg.AxiDataWidth
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as data
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // operations from the dispatcher
    input  logic                           op_valid_i,
    output logic                           op_ready_o,
    input  data_cmd_e                      op_cmd_i,
    input  logic      [    FrameWidth-1:0] op_frame_i,
    input  logic      [   SectorBytes-1:0] op_mask_i,
    input  logic      [    SectorBits-1:0] op_data_i,
    input  logic      [     SmIdWidth-1:0] op_sm_i,
    input  rsp_t                           op_rsp_i,
    input  logic      [  MaxWbIdWidth-1:0] op_wb_i,
    input  logic      [  ByteIdxWidth-1:0] op_offset_i,
    input  amo_op_e                        op_amo_op_i,
    input  amo_size_e                      op_amo_size_i,
    input  logic                           op_hold_i,
    input  logic      [MaxHeldIdWidth-1:0] op_held_i,
    input  logic                           op_through_i,

    // fill writes, always taken
    input  logic                  fill_valid_i,
    input  logic [FrameWidth-1:0] fill_frame_i,
    input  logic [     Lanes-1:0] fill_lanes_i,
    input  logic [SectorBits-1:0] fill_data_i,
    output logic                  fill_blocked_o,
    output logic                  issued_o,

    // responses
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output logic [     SmIdWidth-1:0] rsp_sm_o,
    output rsp_t                      rsp_o,
    output logic                      rsp_hold_o,
    output logic [MaxHeldIdWidth-1:0] rsp_held_o,

    // readout sectors
    output logic      wb_valid_o,
    input  logic      wb_ready_i,
    output wb_write_t wb_o
);

  localparam int unsigned Depth = Cfg.Sets * Cfg.Ways;
  localparam int unsigned RspCountWidth = $clog2(RspDepth + 1);
  localparam int unsigned WbCountWidth = $clog2(WbDepth + 1);

  typedef struct packed {
    data_cmd_e                 cmd;
    logic [FrameWidth-1:0]     frame;
    logic [SectorBytes-1:0]    mask;
    logic [SectorBits-1:0]     data;
    logic [SmIdWidth-1:0]      sm;
    rsp_t                      rsp;
    logic [MaxWbIdWidth-1:0]   wb;
    logic [ByteIdxWidth-1:0]   offset;
    amo_op_e                   amo_op;
    amo_size_e                 amo_size;
    logic                      hold;
    logic [MaxHeldIdWidth-1:0] held;
    logic                      through;
  } entry_t;

  typedef struct packed {
    logic [SmIdWidth-1:0]      sm;
    rsp_t                      rsp;
    logic                      hold;
    logic [MaxHeldIdWidth-1:0] held;
  } out_t;

  entry_t incoming;
  entry_t queue_head;
  entry_t candidate;
  logic queue_push;
  logic queue_pop;
  logic queue_full;
  logic queue_empty;

  logic candidate_valid;
  logic candidate_from_queue;
  logic issue;

  // read stage register
  logic read_valid_q;
  logic read_forward_q;
  entry_t read_entry_q;

  // pending read-modify-write result, waiting for the fp adder while write_wait_q is set
  logic write_valid_q;
  logic write_wait_q;
  logic [FrameWidth-1:0] write_frame_q;
  logic [SectorBits-1:0] write_data_q;

  logic ram_req;
  logic ram_we;
  logic [Lanes-1:0] ram_lane_we;
  logic [FrameWidth-1:0] ram_addr;
  logic [SectorBits-1:0] ram_wdata;
  logic [SectorBits-1:0] ram_rdata;

  logic rsp_push;
  logic rsp_full;
  logic rsp_empty;
  out_t rsp_in;
  out_t rsp_head;
  logic [RspCountWidth-1:0] rsp_count;

  logic wb_push;
  logic wb_full;
  logic wb_empty;
  wb_write_t wb_in;
  logic [WbCountWidth-1:0] wb_count;

  // operation queue with bypass
  always_comb begin
    incoming = '{
        cmd: op_cmd_i,
        frame: op_frame_i,
        mask: op_mask_i,
        data: op_data_i,
        sm: op_sm_i,
        rsp: op_rsp_i,
        wb: op_wb_i,
        offset: op_offset_i,
        amo_op: op_amo_op_i,
        amo_size: op_amo_size_i,
        hold: op_hold_i,
        held: op_held_i,
        through: op_through_i
    };
  end

  // unused count and flag outputs of the queue
  // verilator lint_off PINCONNECTEMPTY
  bxw_fifo #(
      .T    (entry_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(queue_push),
      .data_i(incoming),
      .full_o(queue_full),
      .pop_i(queue_pop),
      .data_o(queue_head),
      .empty_o(queue_empty),
      .count_o(),
      .almost_full_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign op_ready_o = !queue_full;
  assign candidate_from_queue = !queue_empty;
  assign candidate_valid = candidate_from_queue || op_valid_i;
  assign candidate = candidate_from_queue ? queue_head : incoming;
  assign queue_pop = candidate_from_queue && issue;
  assign queue_push = op_valid_i && (candidate_from_queue || !issue);

  // issue rules
  logic fill_now;
  logic write_ready;
  logic drain_now;
  logic port_free;
  logic candidate_merge;
  logic read_merge;
  logic read_fadd;
  logic fadd_done;
  logic rmw_in_flight;
  logic marked_by_read;
  logic marked_by_write;
  logic forward;
  logic needs_port;
  logic needs_rsp;
  logic needs_wb;
  logic rsp_space;
  logic wb_space;
  logic order_ok;

  assign fill_now = fill_valid_i;
  assign write_ready = write_valid_q && !write_wait_q;
  assign drain_now = write_ready && !fill_now;
  assign port_free = !fill_now && !write_ready;

  assign candidate_merge = candidate.cmd == DataRmw || candidate.cmd == DataAtomic;
  assign read_merge = read_valid_q && (read_entry_q.cmd == DataRmw || read_entry_q.cmd == DataAtomic);
  assign read_fadd = read_merge && read_entry_q.cmd == DataAtomic && read_entry_q.amo_op == AmoFadd;
  assign rmw_in_flight = read_merge || write_valid_q;
  assign marked_by_read = read_merge && read_entry_q.frame == candidate.frame;
  assign marked_by_write = write_valid_q && write_frame_q == candidate.frame;

  // A merge takes its base from the write register when that register will
  // hold the newest value of the sector in the next cycle. An fp add leaves
  // the register incomplete until its last stage, so a merge behind it waits.
  always_comb begin
    if (read_merge) begin
      forward = candidate_merge && marked_by_read && !read_fadd;
    end else begin
      forward = candidate_merge && marked_by_write && (!write_wait_q || fadd_done);
    end
  end

  always_comb begin
    needs_port = 1'b0;
    needs_rsp  = 1'b0;
    needs_wb   = 1'b0;
    order_ok   = 1'b1;
    unique case (candidate.cmd)
      DataRead, DataWrite: begin
        needs_port = 1'b1;
        needs_rsp  = 1'b1;
        order_ok   = !marked_by_read && !marked_by_write;
      end
      DataRmw, DataAtomic: begin
        needs_port = !forward;
        needs_rsp  = !candidate.through;
        needs_wb   = candidate.through;
        order_ok   = forward || !rmw_in_flight;
      end
      DataReadout: begin
        needs_port = 1'b1;
        needs_wb   = 1'b1;
        order_ok   = !marked_by_read && !marked_by_write;
      end
      default: begin
        needs_rsp = 1'b1;
      end
    endcase
  end

  // the read stage may still push one entry, so room is counted against it
  assign rsp_space = 32'(rsp_count) + 32'(read_valid_q) < RspDepth;
  assign wb_space = 32'(wb_count) + 32'(read_valid_q) < WbDepth;

  assign issue = candidate_valid
      && order_ok
      && (!needs_port || port_free)
      && (!needs_rsp || rsp_space)
      && (!needs_wb || wb_space);

  assign issued_o = issue;

  // a fill must not pass a pending merge of the frame it overwrites
  assign fill_blocked_o = (read_merge && read_entry_q.frame == fill_frame_i)
      || (write_valid_q && write_frame_q == fill_frame_i);

  // bank port
  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_lane_we = '1;
    ram_addr = candidate.frame;
    ram_wdata = candidate.data;
    if (fill_now) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_lane_we = fill_lanes_i;
      ram_addr = fill_frame_i;
      ram_wdata = fill_data_i;
    end else if (drain_now) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = write_frame_q;
      ram_wdata = write_data_q;
    end else if (issue && needs_port) begin
      ram_req = 1'b1;
      ram_we  = candidate.cmd == DataWrite;
    end
  end

  bxw_ram_1rw #(
      .Depth(Depth),
      .Width(SectorBits),
      .Lanes(Lanes)
  ) u_ram (
      .clk_i    (clk_i),
      .req_i    (ram_req),
      .we_i     (ram_we),
      .lane_we_i(ram_lane_we),
      .addr_i   (ram_addr),
      .wdata_i  (ram_wdata),
      .rdata_o  (ram_rdata)
  );

  // read stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_forward_q <= 1'b0;
    end else begin
      read_valid_q   <= issue;
      read_forward_q <= issue && forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_entry_q <= candidate;
    end
  end

  // atomic unit on the read stage
  logic [SectorBits-1:0] merge_base;
  logic [AmoOperandWidth-1:0] atomic_old;
  logic [SectorBytes-1:0] atomic_mask;
  logic [SectorBits-1:0] atomic_data;
  logic [SectorBytes-1:0] fadd_mask;
  logic [SectorBits-1:0] fadd_data;

  assign merge_base = read_forward_q ? write_data_q : ram_rdata;

  bxw_atomic u_atomic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (read_valid_q && read_entry_q.cmd == DataAtomic),
      .op_i        (read_entry_q.amo_op),
      .size_i      (read_entry_q.amo_size),
      .offset_i    (read_entry_q.offset),
      .operand_i   (read_entry_q.data[AmoOperandWidth-1:0]),
      .compare_i   (read_entry_q.data[2*AmoOperandWidth-1:AmoOperandWidth]),
      .sector_i    (merge_base),
      .old_o       (atomic_old),
      .mask_o      (atomic_mask),
      .data_o      (atomic_data),
      .fadd_valid_o(fadd_done),
      .fadd_mask_o (fadd_mask),
      .fadd_data_o (fadd_data)
  );

  // merge under the byte mask
  logic [SectorBytes-1:0] merge_mask;
  logic [ SectorBits-1:0] merge_data;
  logic [ SectorBits-1:0] merged;
  logic [ SectorBits-1:0] fadd_merged;

  assign merge_mask = read_entry_q.cmd == DataAtomic ? atomic_mask : read_entry_q.mask;
  assign merge_data = read_entry_q.cmd == DataAtomic ? atomic_data : read_entry_q.data;

  always_comb begin
    for (int b = 0; b < SectorBytes; b++) begin
      merged[8*b+:8] = merge_mask[b] ? merge_data[8*b+:8] : merge_base[8*b+:8];
      fadd_merged[8*b+:8] = fadd_mask[b] ? fadd_data[8*b+:8] : write_data_q[8*b+:8];
    end
  end

  // a newer merge of the same sector replaces the pending write
  logic write_load;

  assign write_load = read_merge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_wait_q  <= 1'b0;
    end else begin
      write_valid_q <= write_load || (write_valid_q && !drain_now);
      write_wait_q  <= write_load ? read_fadd : write_wait_q && !fadd_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_load) begin
      write_frame_q <= read_entry_q.frame;
      write_data_q  <= merged;
    end else if (fadd_done) begin
      write_data_q <= fadd_merged;
    end
  end

  // response queue
  always_comb begin
    rsp_in.sm   = read_entry_q.sm;
    rsp_in.rsp  = read_entry_q.rsp;
    rsp_in.hold = read_entry_q.hold;
    rsp_in.held = read_entry_q.held;
    if (read_entry_q.cmd == DataRead) begin
      rsp_in.rsp.data = ram_rdata;
    end else if (read_entry_q.cmd == DataAtomic) begin
      rsp_in.rsp.data = SectorBits'(atomic_old);
    end
  end

  // a write-through is answered by the mshr at its b response
  assign rsp_push = read_valid_q && read_entry_q.cmd != DataReadout && !read_entry_q.through;

  // unused count and flag outputs of the queue
  // verilator lint_off PINCONNECTEMPTY
  bxw_fifo #(
      .T    (out_t),
      .Depth(RspDepth)
  ) u_rsp_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(rsp_push),
      .data_i(rsp_in),
      .full_o(rsp_full),
      .pop_i(rsp_valid_o && rsp_ready_i),
      .data_o(rsp_head),
      .empty_o(rsp_empty),
      .count_o(rsp_count),
      .almost_full_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign rsp_valid_o = !rsp_empty;
  assign rsp_sm_o = rsp_head.sm;
  assign rsp_o = rsp_head.rsp;
  assign rsp_hold_o = rsp_head.hold;
  assign rsp_held_o = rsp_head.held;

  // write-back queue
  always_comb begin
    wb_in.wb = read_entry_q.wb;
    wb_in.sector = SectorIdxWidth'(Bank);
    wb_in.data = read_entry_q.through ? merged : ram_rdata;
  end

  assign wb_push = read_valid_q && (read_entry_q.cmd == DataReadout || read_entry_q.through);

  // unused count and flag outputs of the queue
  // verilator lint_off PINCONNECTEMPTY
  bxw_fifo #(
      .T    (wb_write_t),
      .Depth(WbDepth)
  ) u_wb_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(wb_push),
      .data_i(wb_in),
      .full_o(wb_full),
      .pop_i(wb_valid_o && wb_ready_i),
      .data_o(wb_o),
      .empty_o(wb_empty),
      .count_o(wb_count),
      .almost_full_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign wb_valid_o = !wb_empty;

`ifndef SYNTHESIS
  // queues never overflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(queue_push && queue_full));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp_push && rsp_full));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_push && wb_full));
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> op_ready_o);

  // scoreboard holds one sector and never takes a second one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_load && write_valid_q && !drain_now |-> write_frame_q == read_entry_q.frame);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_forward_q |-> !write_wait_q && write_frame_q == read_entry_q.frame);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && candidate_merge && !forward |-> !rmw_in_flight);

  // an fp add completes into its own waiting register, and nothing merges meanwhile
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fadd_done |-> write_valid_q && write_wait_q && !write_load);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_wait_q && !fadd_done |=> write_wait_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_fadd |=> !fadd_done ##1 fadd_done);

  // a fill never writes a sector with a read-modify-write in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i && write_valid_q |-> fill_frame_i != write_frame_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i && read_merge |-> fill_frame_i != read_entry_q.frame);

  // outputs hold until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ) && $stable(
      rsp_sm_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(
      wb_o
  ));
`endif

endmodule
