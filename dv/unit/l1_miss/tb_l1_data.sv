module tb_l1_data;
  import bxw_pkg::*;
  import bxw_l1_pkg::*;

  localparam l1_cfg_t Cfg = L1CfgDefault;
  localparam int unsigned Ports = Cfg.SlicePorts;
  localparam int unsigned Victims = Cfg.VictimEntries;
  localparam int unsigned Frames = l1_frames(Cfg);
  localparam int unsigned Cycles = 40000;
  localparam int unsigned DrainLimit = 2000;
  localparam logic [SmIdWidth-1:0] SmId = SmIdWidth'(5);

  logic clk;
  logic rst_n;

  logic read_valid;
  bank_addr_t read;
  logic [SectorBits-1:0] read_data;
  bank_write_t write;
  victim_readout_t victim;
  bank_write_t fill_write;
  logic fill_grant;
  logic vf_valid[Ports];
  req_t vf[Ports];
  logic vf_ready[Ports];
  logic vf_done[Ports];
  logic [ReqTagWidth-1:0] vf_done_tag[Ports];

  bxw_l1_data #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .read_valid_i (read_valid),
      .read_i       (read),
      .read_data_o  (read_data),
      .write_i      (write),
      .victim_i     (victim),
      .fill_write_i (fill_write),
      .fill_grant_o (fill_grant),
      .vf_valid_o   (vf_valid),
      .vf_o         (vf),
      .vf_ready_i   (vf_ready),
      .vf_done_i    (vf_done),
      .vf_done_tag_i(vf_done_tag),
      .sm_id_i      (SmId)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    logic [AddrWidth-1:0]  addr;
    logic [SectorBits-1:0] data;
    logic [EpochWidth-1:0] epoch;
    int                    port;
    bit                    known;
    int                    group;
  } victim_fill_t;

  // reference contents of the banks, by frame and sector
  logic            [SectorBits-1:0] contents          [ Frames] [Sectors];
  bit                               known             [ Frames] [Sectors];

  // stages as the unit sees them
  bit                               p3_read;
  bank_addr_t                       p3_read_addr;
  logic            [SectorBits-1:0] p3_expected;
  bit                               p3_expected_known;
  bit                               p3_store;
  bit                               p3_victim;
  victim_readout_t                  p3_victim_info;
  logic            [SectorBits-1:0] p3_victim_data    [Sectors];
  bit                               p3_victim_known   [Sectors];
  bit                               hold_next;

  // victim fills the reference expects, and those sent and not yet acknowledged
  victim_fill_t                     expected_fills    [      $];
  int                               buffered;
  int                               group_left        [      $];
  bit                               tag_out           [    256];
  int                               done_at           [    256];
  int                               done_port         [    256];
  bit                               fill_taken;
  bit                               vf_taken          [  Ports];

  int                               cycle;
  int                               errors;
  bit                               traffic_on;
  int                               reads_checked;
  int                               stores_checked;
  int                               fills_written;
  int                               fills_refused;
  int                               victims_sent;
  int                               victims_dropped;
  int                               vf_held;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [SectorBits-1:0] random_sector();
    logic [SectorBits-1:0] value;
    for (int w = 0; w < SectorBits / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic bank_addr_t random_addr();
    bank_addr_t addr;
    // a few frames, so that reads meet recent writes
    addr.set    = MaxL1SetWidth'($urandom_range(3) * (Cfg.Sets / 4));
    addr.way    = MaxL1WayWidth'($urandom_range(Cfg.Ways - 1));
    addr.sector = SectorIdxWidth'($urandom_range(Sectors - 1));
    return addr;
  endfunction

  function automatic int frame_of(bank_addr_t addr);
    return int'(addr.set) * Cfg.Ways + int'(addr.way);
  endfunction

  task automatic idle_inputs();
    read_valid = 1'b0;
    read       = '0;
    write      = '0;
    victim     = '0;
    fill_write = '0;
    for (int p = 0; p < Ports; p++) begin
      vf_ready[p]    = 1'b0;
      vf_done[p]     = 1'b0;
      vf_done_tag[p] = '0;
      vf_taken[p]    = 1'b0;
    end
    fill_taken = 1'b0;
  endtask

  task automatic drive();
    int choice;
    bit [Sectors-1:0] busy;

    // p3: the store behind last cycle's store read
    write = '0;
    if (p3_store) begin
      write.valid = 1'b1;
      write.addr  = p3_read_addr;
      write.mask  = SectorBytes'({$urandom(), $urandom()});
      write.data  = random_sector();
    end

    // p2: a read, a store read or a victim read-out; nothing right behind a store
    read_valid = 1'b0;
    victim     = '0;
    choice     = $urandom_range(99);
    if (traffic_on && !hold_next) begin
      if (choice < 35) begin
        read_valid = 1'b1;
        read       = random_addr();
      end else if (choice < 50) begin
        read_valid = 1'b1;
        read       = random_addr();
      end else if (choice < 58) begin
        bank_addr_t addr;
        addr           = random_addr();
        victim.valid   = 1'b1;
        victim.set     = addr.set;
        victim.way     = addr.way;
        victim.line    = LineAddrWidth'({$urandom(), $urandom()});
        victim.slice   = SliceIdWidth'($urandom_range(Ports - 1));
        victim.sectors = Sectors'($urandom_range(1, (1 << Sectors) - 1));
        for (int s = 0; s < Sectors; s++) victim.epochs[s] = {$urandom(), $urandom()};
      end
    end
    hold_next = read_valid && choice >= 35 && choice < 50;

    // fill write, held until granted
    if (fill_taken || !fill_write.valid) begin
      fill_write = '0;
      if ($urandom_range(99) < 50) begin
        fill_write.valid = 1'b1;
        fill_write.addr  = random_addr();
        fill_write.mask  = '1;
        fill_write.data  = random_sector();
      end
    end
    fill_taken = 1'b0;

    // victim fill ports and their acknowledges
    for (int p = 0; p < Ports; p++) begin
      vf_ready[p] = $urandom_range(99) < 40;
      vf_done[p]  = 1'b0;
      for (int t = 0; t < 256; t++) begin
        if (tag_out[t] && done_port[t] == p && done_at[t] <= cycle && !vf_done[p]) begin
          vf_done[p]     = 1'b1;
          vf_done_tag[p] = ReqTagWidth'(t);
        end
      end
    end

    #1;
    busy = '0;
    if (read_valid) busy[read.sector] = 1'b1;
    if (victim.valid) busy = busy | victim.sectors;
    if (write.valid) busy[write.addr.sector] = 1'b1;
    if (fill_grant !== (fill_write.valid && !busy[fill_write.addr.sector])) begin
      fail($sformatf("fill grant %0b with banks busy %b", fill_grant, busy));
    end
  endtask

  task automatic sample ();
    // p3 read data from the reference as it stood at p2
    if (p3_read) begin
      if (p3_expected_known && read_data !== p3_expected) fail("read data");
      reads_checked++;
    end

    // p3 victim read-out: sectors kept while entries are free, in any choice
    if (p3_victim) begin
      int wanted;
      int kept;
      wanted = $countones(p3_victim_info.sectors);
      kept   = (Victims - buffered < wanted) ? Victims - buffered : wanted;
      victims_dropped += wanted - kept;
      buffered += kept;
      group_left.push_back(kept);
    end

    // victim fills offered on the ports
    for (int p = 0; p < Ports; p++) begin
      if (vf_valid[p] && !vf_ready[p]) vf_held++;
      if (vf_valid[p] && vf_ready[p]) begin
        int t;
        int found;
        t = int'(vf[p].tag);
        found = -1;
        if (vf[p].kind != ReqVictimFill || vf[p].scope != ScopeGpu || vf[p].sm != SmId || tag_class(
                Cfg, vf[p].tag
            ) != TagVictim || tag_out[t]) begin
          fail($sformatf("victim fill on port %0d: kind, scope, sm or tag %0d", p, t));
        end
        for (int k = 0; k < expected_fills.size(); k++) begin
          if (found < 0 && expected_fills[k].port == p && expected_fills[k].addr == vf[p].addr &&
              expected_fills[k].epoch == vf[p].epoch &&
              (!expected_fills[k].known || expected_fills[k].data == vf[p].data)) begin
            found = k;
          end
        end
        if (found < 0) begin
          fail($sformatf("victim fill on port %0d matches no read-out sector", p));
        end else begin
          if (group_left[expected_fills[found].group] == 0)
            fail("more victim fills sent than kept");
          else group_left[expected_fills[found].group]--;
          expected_fills.delete(found);
        end
        tag_out[t]   = 1'b1;
        done_at[t]   = cycle + $urandom_range(1, 30);
        done_port[t] = p;
        victims_sent++;
      end
      if (vf_done[p]) begin
        tag_out[int'(vf_done_tag[p])] = 1'b0;
        buffered--;
      end
    end

    // bank contents after this cycle's writes
    if (write.valid) begin
      int f;
      logic [SectorBits-1:0] merged;
      f = frame_of(write.addr);
      merged = contents[f][write.addr.sector];
      for (int b = 0; b < SectorBytes; b++) begin
        if (write.mask[b]) merged[b*8+:8] = write.data[b*8+:8];
      end
      if (known[f][write.addr.sector]) stores_checked++;
      contents[f][write.addr.sector] = merged;
    end
    if (fill_write.valid && fill_grant) begin
      contents[frame_of(fill_write.addr)][fill_write.addr.sector] = fill_write.data;
      known[frame_of(fill_write.addr)][fill_write.addr.sector] = 1'b1;
      fill_taken = 1'b1;
      fills_written++;
    end else if (fill_write.valid) begin
      fills_refused++;
    end

    // p2 moves to p3
    p3_read  = read_valid;
    p3_store = read_valid && hold_next;
    if (read_valid) begin
      p3_read_addr      = read;
      p3_expected       = contents[frame_of(read)][read.sector];
      p3_expected_known = known[frame_of(read)][read.sector];
    end
    p3_victim = victim.valid;
    if (victim.valid) begin
      p3_victim_info = victim;
      for (int s = 0; s < Sectors; s++) begin
        p3_victim_data[s]  = contents[int'(victim.set)*Cfg.Ways+int'(victim.way)][s];
        p3_victim_known[s] = known[int'(victim.set)*Cfg.Ways+int'(victim.way)][s];
      end
    end
  endtask

  // read-out sectors become expected fills once their data is settled at p3
  task automatic note_victims();
    if (p3_victim) begin
      for (int s = 0; s < Sectors; s++) begin
        if (p3_victim_info.sectors[s]) begin
          victim_fill_t fill;
          fill.addr  = {p3_victim_info.line, SectorIdxWidth'(s), ByteIdxWidth'(0)};
          fill.data  = p3_victim_data[s];
          fill.epoch = p3_victim_info.epochs[s];
          fill.port  = int'(p3_victim_info.slice);
          fill.known = p3_victim_known[s];
          fill.group = group_left.size();
          expected_fills.push_back(fill);
        end
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    drive();
    @(negedge clk);
    note_victims();
    sample ();
  endtask

  initial begin
    int stall;
    cycle     = 0;
    errors    = 0;
    buffered  = 0;
    hold_next = 1'b0;
    p3_read   = 1'b0;
    p3_store  = 1'b0;
    p3_victim = 1'b0;
    for (int f = 0; f < Frames; f++) for (int s = 0; s < Sectors; s++) known[f][s] = 1'b0;
    for (int t = 0; t < 256; t++) tag_out[t] = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    traffic_on = 1'b1;

    for (int c = 0; c < Cycles; c++) step();
    traffic_on = 1'b0;
    stall = 0;
    while (buffered != 0 && stall < DrainLimit) begin
      step();
      stall++;
    end
    if (stall >= DrainLimit)
      fail($sformatf("%0d victim entries still held after the drain", buffered));
    for (int g = 0; g < group_left.size(); g++) begin
      if (group_left[g] != 0)
        fail($sformatf("read-out %0d: %0d kept sectors never sent", g, group_left[g]));
    end

    $display("tb_l1_data: reads %0d stores %0d fills written %0d refused %0d", reads_checked,
             stores_checked, fills_written, fills_refused);
    $display("tb_l1_data: victim fills sent %0d dropped %0d held %0d", victims_sent,
             victims_dropped, vf_held);
    if (reads_checked < 5000 || stores_checked < 1000 || fills_written < 5000 || fills_refused == 0 ||
        victims_sent < 500 || victims_dropped == 0 || vf_held == 0) begin
      fail("too little traffic reached the checks");
    end
    $display("tb_l1_data: errors %0d", errors);
    if (errors != 0) $fatal(1, "tb_l1_data failed");
    $display("tb_l1_data passed");
    $finish;
  end

endmodule
