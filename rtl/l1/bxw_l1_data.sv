module bxw_l1_data
  import bxw_pkg::*;
  import bxw_l1_pkg::*;
#(
    parameter l1_cfg_t Cfg = L1CfgDefault,
    parameter type req_t = bxw_pkg::req_t,
    localparam int unsigned SlicePorts = Cfg.SlicePorts
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // p2 read, data at p3
    input  logic                        read_valid_i,
    input  bank_addr_t                  read_i,
    output logic       [SectorBits-1:0] read_data_o,

    // p3 store write
    input bank_write_t write_i,

    // p2 victim read-out
    input victim_readout_t victim_i,

    // fill write
    input  bank_write_t fill_write_i,
    output logic        fill_grant_o,

    // victim fills into the ports, acknowledged by tag
    output logic                   vf_valid_o   [SlicePorts],
    output req_t                   vf_o         [SlicePorts],
    input  logic                   vf_ready_i   [SlicePorts],
    input  logic                   vf_done_i    [SlicePorts],
    input  logic [ReqTagWidth-1:0] vf_done_tag_i[SlicePorts],

    input logic [SmIdWidth-1:0] sm_id_i
);

  localparam int unsigned Frames = l1_frames(Cfg);
  localparam int unsigned SetWidth = l1_set_width(Cfg);
  localparam int unsigned WayWidth = l1_way_width(Cfg);
  localparam int unsigned FrameWidth = SetWidth + WayWidth;
  localparam int unsigned Victims = Cfg.VictimEntries;
  localparam int unsigned VictimIdWidth = (Victims > 1) ? $clog2(Victims) : 1;

  typedef struct packed {
    logic [SliceIdWidth-1:0]   slice;
    logic [LineAddrWidth-1:0]  line;
    logic [SectorIdxWidth-1:0] sector;
    logic [EpochWidth-1:0]     epoch;
  } victim_info_t;

  // set and way fields are sized for the large build
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [FrameWidth-1:0] frame_of(logic [MaxL1SetWidth-1:0] set,
                                                     logic [MaxL1WayWidth-1:0] way);
    return {set[SetWidth-1:0], way[WayWidth-1:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // bank requests
  logic         [      Sectors-1:0]                    p2_read;
  logic         [      Sectors-1:0]                    victim_read;
  logic         [      Sectors-1:0]                    p3_write;
  logic         [      Sectors-1:0]                    fill_here;
  logic         [      Sectors-1:0]                    bank_busy;
  logic         [   SectorBits-1:0]                    bank_rdata       [   Sectors];
  logic         [   SectorBits-1:0]                    store_word;
  logic         [   SectorBits-1:0]                    merged_word;

  // p3 view of the p2 reads
  logic                                                read_valid_q;
  bank_addr_t                                          read_addr_q;
  logic                                                victim_valid_q;
  logic         [      Sectors-1:0]                    victim_sectors_q;
  logic         [ SliceIdWidth-1:0]                    victim_slice_q;
  logic         [LineAddrWidth-1:0]                    victim_line_q;
  logic         [      Sectors-1:0][   EpochWidth-1:0] victim_epochs_q;

  // victim-fill buffer
  logic         [      Victims-1:0]                    entry_valid_q;
  logic         [      Victims-1:0]                    entry_sent_q;
  victim_info_t                                        entry_info_q     [   Victims];
  logic         [   SectorBits-1:0]                    entry_data_q     [   Victims];
  logic         [      Victims-1:0]                    entry_take;
  logic         [      Sectors-1:0][VictimIdWidth-1:0] sector_entry;
  logic         [      Sectors-1:0]                    sector_kept;
  logic         [      Victims-1:0]                    entry_done;
  logic         [      Victims-1:0]                    entry_sent;
  logic         [VictimIdWidth-1:0]                    offer_index      [SlicePorts];

  // bank use at p2 and p3
  for (genvar bank = 0; bank < Sectors; bank++) begin : gen_use
    assign p2_read[bank] = read_valid_i && read_i.sector == SectorIdxWidth'(bank);
    assign victim_read[bank] = victim_i.valid && victim_i.sectors[bank];
    assign p3_write[bank] = write_i.valid && write_i.addr.sector == SectorIdxWidth'(bank);
    assign fill_here[bank] = fill_write_i.valid && fill_write_i.addr.sector == SectorIdxWidth'(bank);
    assign bank_busy[bank] = p2_read[bank] || victim_read[bank] || p3_write[bank];
  end

  // a fill takes a cycle in which its bank is neither read at p2 nor written at p3
  assign fill_grant_o = fill_write_i.valid && !bank_busy[fill_write_i.addr.sector];

  // store merge with the word its p2 read left on the bank output
  assign store_word   = bank_rdata[write_i.addr.sector];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < SectorBytes; byte_index++) begin
      merged_word[byte_index*8+:8] = write_i.mask[byte_index] ?
          write_i.data[byte_index*8+:8] : store_word[byte_index*8+:8];
    end
  end

  // banks, one per sector index
  for (genvar bank = 0; bank < Sectors; bank++) begin : gen_bank
    logic                  request;
    logic                  write;
    logic [FrameWidth-1:0] frame;
    logic [SectorBits-1:0] wdata;

    assign request = bank_busy[bank] || (fill_grant_o && fill_here[bank]);
    assign write   = p3_write[bank] || (fill_grant_o && fill_here[bank]);

    always_comb begin
      if (p3_write[bank]) begin
        frame = frame_of(write_i.addr.set, write_i.addr.way);
      end else if (p2_read[bank]) begin
        frame = frame_of(read_i.set, read_i.way);
      end else if (victim_read[bank]) begin
        frame = frame_of(victim_i.set, victim_i.way);
      end else begin
        frame = frame_of(fill_write_i.addr.set, fill_write_i.addr.way);
      end
    end

    assign wdata = p3_write[bank] ? merged_word : fill_write_i.data;

    bxw_ram_1rw #(
        .Depth(Frames),
        .Width(SectorBits),
        .Lanes(1)
    ) u_ram (
        .clk_i    (clk_i),
        .req_i    (request),
        .we_i     (write),
        .lane_we_i(1'b1),
        .addr_i   (frame),
        .wdata_i  (wdata),
        .rdata_o  (bank_rdata[bank])
    );
  end

  // p3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      victim_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= read_valid_i;
      victim_valid_q <= victim_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q      <= read_i;
    victim_sectors_q <= victim_i.sectors;
    victim_slice_q   <= victim_i.slice;
    victim_line_q    <= victim_i.line;
    victim_epochs_q  <= victim_i.epochs;
  end

  assign read_data_o = bank_rdata[read_addr_q.sector];

  // hinted sectors take free entries in sector order, the rest are dropped
  always_comb begin
    logic [Victims-1:0] open_entries;
    open_entries = ~entry_valid_q;
    entry_take   = '0;
    sector_entry = '0;
    sector_kept  = '0;
    for (int unsigned sector = 0; sector < Sectors; sector++) begin
      if (victim_valid_q && victim_sectors_q[sector]) begin
        for (int entry = Victims - 1; entry >= 0; entry--) begin
          if (open_entries[entry]) begin
            sector_entry[sector] = VictimIdWidth'(entry);
            sector_kept[sector]  = 1'b1;
          end
        end
        if (sector_kept[sector]) begin
          open_entries[sector_entry[sector]] = 1'b0;
          entry_take[sector_entry[sector]]   = 1'b1;
        end
      end
    end
  end

  // offers, one entry per port, held until taken
  for (genvar port = 0; port < SlicePorts; port++) begin : gen_offer
    logic [      Victims-1:0] waiting;
    logic [VictimIdWidth-1:0] pick;
    logic                     held_q;
    logic [VictimIdWidth-1:0] held_index_q;
    logic [VictimIdWidth-1:0] index;
    req_t                     offer;

    for (genvar entry = 0; entry < Victims; entry++) begin : gen_waiting
      assign waiting[entry] = entry_valid_q[entry] && !entry_sent_q[entry] &&
          32'(entry_info_q[entry].slice) == port;
    end

    always_comb begin
      pick = '0;
      for (int entry = Victims - 1; entry >= 0; entry--) begin
        if (waiting[entry]) begin
          pick = VictimIdWidth'(entry);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q       <= 1'b0;
        held_index_q <= '0;
      end else begin
        held_q       <= vf_valid_o[port] && !vf_ready_i[port];
        held_index_q <= index;
      end
    end

    assign index = held_q ? held_index_q : pick;
    assign offer_index[port] = index;
    assign vf_valid_o[port] = |waiting;

    assign offer.kind = ReqVictimFill;
    assign offer.scope = ScopeGpu;
    assign offer.sm = sm_id_i;
    assign offer.tag = victim_tag(Cfg, 32'(index));
    assign offer.addr = {entry_info_q[index].line, entry_info_q[index].sector, ByteIdxWidth'(0)};
    assign offer.mask = '0;
    assign offer.data = entry_data_q[index];
    assign offer.amo_op = AmoAdd;
    assign offer.amo_size = AmoSize32;
    assign offer.epoch = entry_info_q[index].epoch;
    assign vf_o[port] = offer;
  end

  // entry state
  for (genvar entry = 0; entry < Victims; entry++) begin : gen_entry
    logic [SlicePorts-1:0] done_port;
    logic [SlicePorts-1:0] sent_port;

    for (genvar port = 0; port < SlicePorts; port++) begin : gen_port
      assign done_port[port] = vf_done_i[port] && vf_done_tag_i[port] == victim_tag(Cfg, entry);
      assign sent_port[port] = vf_valid_o[port] && vf_ready_i[port] &&
          offer_index[port] == VictimIdWidth'(entry);
    end

    assign entry_done[entry] = |done_port;
    assign entry_sent[entry] = |sent_port;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_valid_q[entry] <= 1'b0;
        entry_sent_q[entry]  <= 1'b0;
      end else if (entry_take[entry]) begin
        entry_valid_q[entry] <= 1'b1;
        entry_sent_q[entry]  <= 1'b0;
      end else begin
        if (entry_done[entry]) begin
          entry_valid_q[entry] <= 1'b0;
        end
        if (entry_sent[entry]) begin
          entry_sent_q[entry] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned sector = 0; sector < Sectors; sector++) begin
        if (entry_take[entry] && sector_kept[sector] && sector_entry[sector] == VictimIdWidth'(entry)) begin
          entry_info_q[entry].slice  <= victim_slice_q;
          entry_info_q[entry].line   <= victim_line_q;
          entry_info_q[entry].sector <= SectorIdxWidth'(sector);
          entry_info_q[entry].epoch  <= victim_epochs_q[sector];
          entry_data_q[entry]        <= bank_rdata[sector];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // bank use
  a_read_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (p2_read & p3_write) == '0);
  a_victim_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (victim_read & p3_write) == '0);
  a_read_or_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_valid_i && victim_i.valid));
  a_store_read_before :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i.valid |-> read_valid_q && read_addr_q == write_i.addr);
  a_fill_full_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_write_i.valid |-> &fill_write_i.mask);
  a_fill_grant_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_grant_o |-> !p2_read[fill_write_i.addr.sector] && !p3_write[fill_write_i.addr.sector] &&
      !victim_read[fill_write_i.addr.sector]);

  // victim-fill buffer
  a_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_done & ~(entry_valid_q & entry_sent_q)) == '0);
  a_sent_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_sent & entry_sent_q) == '0);
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entry_take & entry_valid_q) == '0);

  for (genvar port = 0; port < SlicePorts; port++) begin : gen_port_checks
    a_vf_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vf_valid_o[port] && !vf_ready_i[port] |=> vf_valid_o[port] && $stable(
        gen_offer[port].offer
    ));
    a_vf_done_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni) vf_done_i[port] |-> tag_class(
        Cfg, vf_done_tag_i[port]
    ) == TagVictim);
  end
`endif

endmodule
