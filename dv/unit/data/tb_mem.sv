module tb_mem;
  import bxw_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned DataWidth = Cfg.AxiDataWidth;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned MshrIdWidth = mshr_id_width(Cfg);

  // axi shapes of the build
`ifdef BXW_SMALL
  localparam logic [31:0] BuildExpected = 32'h0046_0808;
  localparam int unsigned LenExpected = 7;
  localparam int unsigned SectorLenExpected = 1;
  localparam int unsigned SizeExpected = 4;
`else
  localparam logic [31:0] BuildExpected = 32'h0057_1020;
  localparam int unsigned LenExpected = 3;
  localparam int unsigned SectorLenExpected = 0;
  localparam int unsigned SizeExpected = 5;
`endif
  localparam int unsigned BusBytes = 1 << SizeExpected;
  localparam int unsigned MaxBeats = 8;
  localparam int unsigned AtomicIdBase = 128;
  localparam int unsigned AtomicSlots = 8;
  localparam int unsigned ReadSliceDepth = 2;
  localparam logic [1:0] Incr = 2'b01;
  localparam logic [1:0] Wrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExokay = 2'b01;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // response order and error asked of the memory for one atomic
  localparam int OrderAny = 0;
  localparam int OrderReadFirst = 1;
  localparam int OrderResponseFirst = 2;
  localparam int OrderTogether = 3;
  localparam int FaultNone = 0;
  localparam int FaultRead = 1;
  localparam int FaultResponse = 2;
  localparam int FaultBoth = 3;

  logic clk;
  logic rst_n;
  int   errors;
  int   cycle;

  logic ar_valid, ar_ready, r_valid, r_last, r_ready, aw_valid, aw_ready;
  logic aw_sector;
  logic [SectorIdxWidth-1:0] aw_sector_index;
  logic w_valid, w_last, w_ready, b_valid;
  logic [AxiIdWidth-1:0] ar_id, r_id, aw_id, b_id;
  logic [LineAddrWidth-1:0] ar_line, aw_line, error_line;
  logic [DataWidth-1:0] r_data, w_data;
  logic [StrbWidth-1:0] w_strb;
  logic [1:0] r_resp, b_resp;
  logic amo_valid, amo_ready, amo_done_valid, amo_done_error;
  logic [MshrIdWidth-1:0] amo_id, amo_done_id;
  logic [AddrWidth-1:0] amo_addr;
  amo_op_e amo_op;
  amo_size_e amo_size;
  logic [63:0] amo_operand, amo_compare, amo_done_data;
  events_t events;
  logic [1:0] policy;
  logic [5:0] threshold;
  logic [31:0] epoch_length;
  logic [15:0] budget, window, low_mark;
  logic forced_enable[ForcedWindows];
  line_mode_e forced_mode[ForcedWindows];
  logic [RegionAddrWidth-1:0] forced_base[ForcedWindows];
  logic [5:0] forced_size[ForcedWindows];

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready, arvalid, arready;
  logic rvalid, rready, rlast;
  logic [AxiIdWidth-1:0] awid, bid, arid, rid;
  logic [AddrWidth-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [5:0] awatop;
  logic [DataWidth-1:0] wdata, rdata;
  logic [StrbWidth-1:0] wstrb;
  logic psel, penable, pwrite, pready, pslverr, irq;
  logic [ApbAddrWidth-1:0] paddr;
  logic [31:0] pwdata, prdata;

  bxw_mem #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ar_valid_i       (ar_valid),
      .ar_id_i          (ar_id),
      .ar_line_i        (ar_line),
      .ar_ready_o       (ar_ready),
      .r_valid_o        (r_valid),
      .r_id_o           (r_id),
      .r_data_o         (r_data),
      .r_resp_o         (r_resp),
      .r_last_o         (r_last),
      .r_ready_i        (r_ready),
      .aw_valid_i       (aw_valid),
      .aw_id_i          (aw_id),
      .aw_line_i        (aw_line),
      .aw_sector_i      (aw_sector),
      .aw_sector_index_i(aw_sector_index),
      .aw_ready_o       (aw_ready),
      .w_valid_i        (w_valid),
      .w_data_i         (w_data),
      .w_strb_i         (w_strb),
      .w_last_i         (w_last),
      .w_ready_o        (w_ready),
      .b_valid_o        (b_valid),
      .b_id_o           (b_id),
      .b_resp_o         (b_resp),
      .amo_valid_i      (amo_valid),
      .amo_ready_o      (amo_ready),
      .amo_id_i         (amo_id),
      .amo_addr_i       (amo_addr),
      .amo_op_i         (amo_op),
      .amo_size_i       (amo_size),
      .amo_operand_i    (amo_operand),
      .amo_compare_i    (amo_compare),
      .amo_done_valid_o (amo_done_valid),
      .amo_done_id_o    (amo_done_id),
      .amo_done_data_o  (amo_done_data),
      .amo_done_error_o (amo_done_error),
      .events_i         (events),
      .error_line_i     (error_line),
      .init_done_i      (1'b1),
      .policy_o         (policy),
      .threshold_o      (threshold),
      .epoch_length_o   (epoch_length),
      .budget_o         (budget),
      .window_o         (window),
      .low_mark_o       (low_mark),
      .forced_enable_o  (forced_enable),
      .forced_mode_o    (forced_mode),
      .forced_base_o    (forced_base),
      .forced_size_o    (forced_size),
      .axi_awvalid_o    (awvalid),
      .axi_awready_i    (awready),
      .axi_awid_o       (awid),
      .axi_awaddr_o     (awaddr),
      .axi_awlen_o      (awlen),
      .axi_awsize_o     (awsize),
      .axi_awburst_o    (awburst),
      .axi_awcache_o    (awcache),
      .axi_awprot_o     (awprot),
      .axi_awatop_o     (awatop),
      .axi_wvalid_o     (wvalid),
      .axi_wready_i     (wready),
      .axi_wdata_o      (wdata),
      .axi_wstrb_o      (wstrb),
      .axi_wlast_o      (wlast),
      .axi_bvalid_i     (bvalid),
      .axi_bready_o     (bready),
      .axi_bid_i        (bid),
      .axi_bresp_i      (bresp),
      .axi_arvalid_o    (arvalid),
      .axi_arready_i    (arready),
      .axi_arid_o       (arid),
      .axi_araddr_o     (araddr),
      .axi_arlen_o      (arlen),
      .axi_arsize_o     (arsize),
      .axi_arburst_o    (arburst),
      .axi_arcache_o    (arcache),
      .axi_arprot_o     (arprot),
      .axi_rvalid_i     (rvalid),
      .axi_rready_o     (rready),
      .axi_rid_i        (rid),
      .axi_rdata_i      (rdata),
      .axi_rresp_i      (rresp),
      .axi_rlast_i      (rlast),
      .apb_psel_i       (psel),
      .apb_penable_i    (penable),
      .apb_pwrite_i     (pwrite),
      .apb_paddr_i      (paddr),
      .apb_pwdata_i     (pwdata),
      .apb_pstrb_i      (4'hf),
      .apb_pprot_i      (3'b000),
      .apb_prdata_o     (prdata),
      .apb_pready_o     (pready),
      .apb_pslverr_o    (pslverr),
      .irq_o            (irq)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void check(bit condition, string text);
    if (!condition) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  function automatic logic [DataWidth-1:0] random_data();
    logic [DataWidth-1:0] value;
    for (int i = 0; i < DataWidth / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [DataWidth-1:0] byte_mask(logic [StrbWidth-1:0] strobes);
    logic [DataWidth-1:0] mask;
    for (int i = 0; i < StrbWidth; i++) mask[8*i+:8] = {8{strobes[i]}};
    return mask;
  endfunction

  function automatic logic [StrbWidth-1:0] lane_strobes(int first, int bytes);
    logic [StrbWidth-1:0] strobes;
    strobes = '0;
    for (int i = first; i < first + bytes; i++) strobes[i] = 1'b1;
    return strobes;
  endfunction

  function automatic longint unsigned lanes_value(logic [DataWidth-1:0] data, int first, int bytes);
    longint unsigned value;
    value = 0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = data[8*(first+i)+:8];
    return value;
  endfunction

  function automatic longint unsigned size_mask(int bytes);
    return (bytes == 8) ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
  endfunction

  // awatop of each operation
  function automatic logic [5:0] expected_atop(amo_op_e op);
    case (op)
      AmoAdd:  return 6'b100000;
      AmoAnd:  return 6'b100001;
      AmoXor:  return 6'b100010;
      AmoOr:   return 6'b100011;
      AmoMax:  return 6'b100100;
      AmoMin:  return 6'b100101;
      AmoMaxU: return 6'b100110;
      AmoMinU: return 6'b100111;
      AmoExch: return 6'b110000;
      AmoCas:  return 6'b110001;
      default: return 6'b000000;
    endcase
  endfunction

  // apb
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] value,
                     output logic [31:0] data, output logic error);
    psel   <= 1'b1;
    pwrite <= write;
    paddr  <= address;
    pwdata <= value;
    @(posedge clk);
    #1 penable <= 1'b1;
    #1;
    data  = prdata;
    error = pslverr;
    check(pready, "pready low in the access phase");
    @(posedge clk);
    #1 psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic read_expect(logic [11:0] address, logic [31:0] value, string name);
    logic [31:0] data;
    logic error;
    apb(0, address, 0, data, error);
    check(!error, $sformatf("%s: unexpected pslverr", name));
    check(data === value, $sformatf("%s: read %08x, expected %08x", name, data, value));
  endtask

  task automatic write(logic [11:0] address, logic [31:0] value);
    logic [31:0] data;
    logic error;
    apb(1, address, value, data, error);
    check(!error, $sformatf("write %03x: unexpected pslverr", address));
  endtask

  task automatic pulse(events_t value, int times);
    repeat (times) begin
      @(posedge clk);
      #1 events = value;
      @(posedge clk);
      #1 events = '0;
    end
  endtask

  // memory contents, bytes never written follow a fixed pattern
  byte unsigned memory[longint unsigned];

  function automatic byte unsigned memory_byte(longint unsigned address);
    if (memory.exists(address)) return memory[address];
    return byte'((address * 97) ^ (address >> 7) ^ 8'h5a);
  endfunction

  function automatic longint unsigned memory_read(longint unsigned address, int bytes);
    longint unsigned value;
    value = 0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = memory_byte(address + i);
    return value;
  endfunction

  function automatic void memory_write(longint unsigned address, int bytes, longint unsigned value);
    for (int i = 0; i < bytes; i++) memory[address+i] = value[8*i+:8];
  endfunction

  // requests of the bench on the mshr side
  typedef struct {
    int id;
    logic [LineAddrWidth-1:0] line;
    bit sector;
    int sector_index;
    int beats;
    logic [DataWidth-1:0] data[MaxBeats];
    logic [StrbWidth-1:0] strb[MaxBeats];
    logic [1:0] resp;
    bit response_sent;
  } write_job_t;

  typedef struct {
    int id;
    logic [AddrWidth-1:0] addr;
    amo_op_e op;
    amo_size_e size;
    logic [63:0] operand;
    logic [63:0] compare;
    int order;
    int fault;
    bit executed;
    longint unsigned old;
    bit read_seen;
    bit response_seen;
    int read_cycle;
    int response_cycle;
  } atomic_job_t;

  // beats and responses that the memory still has to send
  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic [1:0] resp;
    bit last;
    int due;
  } read_beat_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
    int due;
  } response_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [5:0] atop;
  } address_t;

  typedef struct {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    bit last;
  } beat_t;

  int read_jobs[$];
  write_job_t aw_jobs[$];
  write_job_t w_jobs[$];
  atomic_job_t atomic_jobs[$];
  write_job_t write_expect[int];
  atomic_job_t atomic_expect[int];
  read_beat_t read_beats_expected[$];
  bit mshr_busy[int];
  bit tracker_busy[int];
  bit atomic_line_busy[longint unsigned];

  address_t aw_queue[$];
  beat_t w_queue[$];
  read_beat_t read_pending[$];
  response_t response_pending[$];
  read_beat_t read_presented;
  response_t response_presented;

  // knobs
  int aw_ready_percent;
  int w_ready_percent;
  int ar_ready_percent;
  int r_ready_percent;
  int valid_percent;
  bit aw_hold;
  bit w_hold;
  bit atomic_hold;
  int fill_beats_allowed;
  bit model_on;
  int w_beat;

  // coverage
  int atomic_ops[AmoFadd][2];
  int compare_incr;
  int compare_wrap;
  int compare_hit;
  int compare_miss;
  int read_first;
  int response_first;
  int together;
  int read_faults;
  int response_faults;
  int sector_writes[Sectors];
  int zero_mask_writes;
  int write_response_errors;
  int line_writes;
  int reads_done;
  int atomics_done;
  int aw_stalls;
  int w_stalls;
  int mshr_aw_stalls;
  int mshr_w_stalls;
  int atomic_stalls;
  int atomic_behind_write;
  int atomic_beat_held_full;

  // fill beats in the read slice, and whether the slice was out of reset at the last edge
  int read_slice_count;
  bit slice_live;
  bit atomic_refused;

  // write addresses taken by the slice and not yet on axi, per source
  int atomic_waiting;
  int write_waiting;
  int same_source_run;
  int longest_run;
  bit last_source_atomic;

  function automatic void model_clear();
    read_jobs.delete();
    aw_jobs.delete();
    w_jobs.delete();
    atomic_jobs.delete();
    write_expect.delete();
    atomic_expect.delete();
    read_beats_expected.delete();
    mshr_busy.delete();
    tracker_busy.delete();
    atomic_line_busy.delete();
    aw_queue.delete();
    w_queue.delete();
    read_pending.delete();
    response_pending.delete();
    w_beat = 0;
    read_slice_count = 0;
    atomic_refused = 0;
    atomic_waiting = 0;
    write_waiting = 0;
    same_source_run = 0;
  endfunction

  function automatic bit model_idle();
    return read_jobs.size() == 0 && aw_jobs.size() == 0 && w_jobs.size() == 0 &&
        atomic_jobs.size() == 0 && write_expect.num() == 0 && atomic_expect.num() == 0 &&
        read_beats_expected.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        read_pending.size() == 0 && response_pending.size() == 0 && !rvalid && !bvalid;
  endfunction

  function automatic int free_index(ref bit busy[int], input int count);
    int candidate;
    for (int tries = 0; tries < 4 * count; tries++) begin
      candidate = $urandom_range(count - 1);
      if (!busy.exists(candidate)) return candidate;
    end
    for (int i = 0; i < count; i++) begin
      if (!busy.exists(i)) return i;
    end
    return -1;
  endfunction

  // new requests
  function automatic bit new_read();
    int id;
    id = free_index(mshr_busy, Cfg.Mshrs);
    if (id < 0) return 0;
    mshr_busy[id] = 1;
    read_jobs.push_back(id);
    return 1;
  endfunction

  // strobe_kind 0 random bytes, 1 every byte, 2 none, 3 whole sectors at random
  function automatic bit new_write(bit sector, int sector_index, int strobe_kind, logic [1:0] resp);
    write_job_t job;
    int id;
    id = free_index(tracker_busy, Cfg.Trackers);
    if (id < 0) return 0;
    tracker_busy[id] = 1;
    job.id = id;
    job.line = LineAddrWidth'({$urandom, $urandom});
    job.sector = sector;
    job.sector_index = sector_index;
    job.beats = sector ? SectorLenExpected + 1 : LenExpected + 1;
    job.resp = resp;
    job.response_sent = 0;
    for (int b = 0; b < MaxBeats; b++) begin
      job.data[b] = random_data();
      case (strobe_kind)
        0: job.strb[b] = StrbWidth'(random_data());
        1: job.strb[b] = '1;
        2: job.strb[b] = '0;
        default: job.strb[b] = $urandom_range(1) ? '1 : '0;
      endcase
    end
    if (strobe_kind == 3 && !sector) begin
      // a write-back sets or clears the strobes of a whole sector
      for (int s = 0; s < Sectors; s++) begin
        bit dirty;
        dirty = $urandom_range(1);
        for (int b = 0; b < job.beats; b++) begin
          if (b * BusBytes / SectorBytes == s) job.strb[b] = dirty ? '1 : '0;
        end
      end
    end
    aw_jobs.push_back(job);
    w_jobs.push_back(job);
    write_expect[id] = job;
    return 1;
  endfunction

  function automatic longint unsigned atomic_address(int word, amo_size_e size);
    longint unsigned line;
    longint unsigned address;
    for (int tries = 0; tries < 64; tries++) begin
      line = {$urandom_range(255), 7'b0} + 64'h0000_4000_0000;
      if (!atomic_line_busy.exists(line)) break;
    end
    address = line + BusBytes * $urandom_range(LenExpected) + 4 * word;
    if (size == AmoSize64) address = address & ~64'h7;
    return address;
  endfunction

  function automatic bit new_atomic(amo_op_e op, amo_size_e size, int word, int order, int fault,
                                    bit compare_hit_wanted);
    atomic_job_t job;
    int id;
    int bytes;
    id = free_index(mshr_busy, Cfg.Mshrs);
    if (id < 0) return 0;
    mshr_busy[id] = 1;
    bytes = (size == AmoSize64) ? 8 : 4;
    job.id = id;
    job.addr = AddrWidth'(atomic_address(word, size));
    atomic_line_busy[job.addr&~48'h7f] = 1;
    job.op = op;
    job.size = size;
    job.operand = {$urandom, $urandom};
    job.compare = {$urandom, $urandom};
    if (compare_hit_wanted) job.compare = memory_read(job.addr, bytes);
    job.order = order;
    job.fault = fault;
    job.executed = 0;
    job.read_seen = 0;
    job.response_seen = 0;
    atomic_jobs.push_back(job);
    return 1;
  endfunction

  // memory side of a plain write
  function automatic void perform_write(address_t address, beat_t beats[$]);
    write_job_t job;
    logic [AddrWidth-1:0] expected_addr;
    if (!write_expect.exists(int'(address.id))) begin
      check(0, $sformatf("write with unknown awid %0d", address.id));
      return;
    end
    job = write_expect[int'(address.id)];
    expected_addr = job.sector ? {job.line, 2'(job.sector_index), 5'b0} : {job.line, 7'b0};
    check(address.addr == expected_addr, $sformatf(
          "awaddr %h, expected %h for id %0d", address.addr, expected_addr, address.id));
    check(address.len == (job.sector ? SectorLenExpected : LenExpected), $sformatf(
          "awlen %0d for id %0d", address.len, address.id));
    check(address.size == SizeExpected && address.burst == Incr && address.atop == 0, $sformatf(
          "aw size, burst or atop of id %0d", address.id));
    check(beats.size() == job.beats, $sformatf(
          "write id %0d got %0d beats, expected %0d", address.id, beats.size(), job.beats));
    foreach (beats[b]) begin
      if (b >= job.beats) break;
      check(beats[b].strb == job.strb[b], $sformatf(
            "write id %0d beat %0d strobes %h", address.id, b, beats[b].strb));
      check((beats[b].data & byte_mask(job.strb[b])) == (job.data[b] & byte_mask(job.strb[b])),
            $sformatf("write id %0d beat %0d data", address.id, b));
      for (int i = 0; i < StrbWidth; i++) begin
        if (beats[b].strb[i]) memory[address.addr+b*BusBytes+i] = beats[b].data[8*i+:8];
      end
    end
    if (job.sector) begin
      sector_writes[job.sector_index]++;
      if (job.strb[0] == 0 && job.strb[job.beats-1] == 0) zero_mask_writes++;
    end else begin
      line_writes++;
    end
    response_pending.push_back('{address.id, job.resp, cycle + $urandom_range(1, 12)});
  endfunction

  function automatic logic [1:0] error_resp();
    return $urandom_range(1) ? RespSlverr : RespDecerr;
  endfunction

  // memory side of an axi5 atomic, read from the transaction alone
  function automatic void perform_atomic(address_t address, beat_t beat);
    atomic_job_t job;
    int id;
    int total;
    int bytes;
    int lane;
    int read_delay;
    int response_delay;
    longint unsigned operand;
    longint unsigned swap;
    longint unsigned old;
    longint unsigned value;
    longint unsigned expected;
    longint signed old_signed;
    longint signed operand_signed;
    logic [StrbWidth-1:0] strobes;
    logic [DataWidth-1:0] read_data;
    logic [1:0] read_resp;
    logic [1:0] response_resp;
    bit reference_writes;
    bit compare;

    id = int'(address.id) - AtomicIdBase;
    if (!atomic_expect.exists(id) || atomic_expect[id].executed) begin
      check(0, $sformatf("atomic with unexpected awid %0d", address.id));
      return;
    end
    job = atomic_expect[id];
    compare = address.atop == 6'b110001;
    total = 1 << address.size;
    bytes = compare ? total / 2 : total;
    lane = address.addr % BusBytes;

    // the request as it must appear on axi
    check(address.atop == expected_atop(job.op), $sformatf(
          "atomic %0d awatop %b, op %s", id, address.atop, job.op.name()));
    check(address.addr == job.addr && address.len == 0, $sformatf(
          "atomic %0d awaddr %h or awlen %0d", id, address.addr, address.len));
    check(bytes == ((job.size == AmoSize64) ? 8 : 4), $sformatf(
          "atomic %0d awsize %0d", id, address.size));
    if (compare) begin
      check(address.burst == ((address.addr % total == 0) ? Incr : Wrap), $sformatf(
            "atomic %0d compare burst %b at %h", id, address.burst, address.addr));
      strobes = lane_strobes(lane - (address.addr % total), total);
      if (address.addr % total == 0) compare_incr++;
      else compare_wrap++;
    end else begin
      check(address.burst == Incr, $sformatf("atomic %0d burst %b", id, address.burst));
      strobes = lane_strobes(lane, bytes);
    end
    check(beat.last && beat.strb == strobes, $sformatf(
          "atomic %0d strobes %h, expected %h", id, beat.strb, strobes));

    // axi5 semantics on the memory
    operand = lanes_value(beat.data, lane, bytes);
    old = memory_read(address.addr, bytes);
    value = old;
    if (compare) begin
      swap =
          lanes_value(beat.data, (address.addr % total == 0) ? lane + bytes : lane - bytes, bytes);
      if (old == operand) begin
        value = swap;
        compare_hit++;
      end else begin
        compare_miss++;
      end
    end else if (address.atop == 6'b110000) begin
      value = operand;
    end else begin
      old_signed = (bytes == 8) ? longint'(old) : longint'(int'(old[31:0]));
      operand_signed = (bytes == 8) ? longint'(operand) : longint'(int'(operand[31:0]));
      case (address.atop[2:0])
        3'd0: value = old + operand;
        3'd1: value = old & ~operand;
        3'd2: value = old ^ operand;
        3'd3: value = old | operand;
        3'd4: value = (old_signed > operand_signed) ? old : operand;
        3'd5: value = (old_signed < operand_signed) ? old : operand;
        3'd6: value = (old > operand) ? old : operand;
        default: value = (old < operand) ? old : operand;
      endcase
    end
    value = value & size_mask(bytes);

    // what the request must leave in memory
    if (job.size == AmoSize64) begin
      reference_writes =
          atomic_reference::reference64(job.op, old, job.operand, job.compare, expected);
    end else begin
      int unsigned expected32;
      reference_writes = atomic_reference::reference32(job.op, old[31:0], job.operand[31:0],
                                                       job.compare[31:0], expected32);
      expected = expected32;
    end
    if (!reference_writes) expected = old;
    if (value != expected) begin
      check(0, $sformatf(
            "atomic %0d %s: memory would hold %h, expected %h", id, job.op.name(), value, expected
            ));
      $display("old %h, operand %h, compare %h", old, job.operand, job.compare);
    end

    if (job.fault == FaultNone) memory_write(address.addr, bytes, value);
    job.executed = 1;
    job.old = old;
    atomic_ops[int'(job.op)][int'(job.size)]++;
    atomic_expect[id] = job;

    // one read beat, the old value in the lanes of the address
    read_data = random_data();
    for (int i = 0; i < bytes; i++) read_data[8*(lane+i)+:8] = old[8*i+:8];
    read_delay = $urandom_range(1, 12);
    response_delay = $urandom_range(1, 12);
    case (job.order)
      OrderReadFirst: response_delay = read_delay + $urandom_range(3, 10);
      OrderResponseFirst: read_delay = response_delay + $urandom_range(3, 10);
      OrderTogether: response_delay = read_delay;
      default: ;
    endcase
    read_resp = ($urandom_range(3) == 0) ? RespExokay : RespOkay;
    response_resp = RespOkay;
    if (job.fault == FaultRead || job.fault == FaultBoth) read_resp = error_resp();
    if (job.fault == FaultResponse || job.fault == FaultBoth) response_resp = error_resp();
    read_pending.push_back('{address.id, read_data, read_resp, 1'b1, cycle + read_delay});
    response_pending.push_back('{address.id, response_resp, cycle + response_delay});
  endfunction

  // w beats go with the write addresses in order
  task automatic pair_writes();
    while (aw_queue.size() > 0) begin
      int end_beat;
      beat_t beats[$];
      end_beat = -1;
      foreach (w_queue[i]) begin
        if (w_queue[i].last) begin
          end_beat = i;
          break;
        end
      end
      if (end_beat < 0) begin
        check(w_queue.size() <= int'(aw_queue[0].len), $sformatf(
              "%0d w beats without wlast for awlen %0d", w_queue.size(), aw_queue[0].len));
        break;
      end
      check(end_beat == int'(aw_queue[0].len), $sformatf(
            "w burst of %0d beats for awid %0d with awlen %0d",
            end_beat + 1,
            aw_queue[0].id,
            aw_queue[0].len
            ));
      for (int i = 0; i <= end_beat; i++) beats.push_back(w_queue.pop_front());
      if (aw_queue[0].atop != 0) perform_atomic(aw_queue[0], beats[0]);
      else perform_write(aw_queue[0], beats);
      void'(aw_queue.pop_front());
    end
  endtask

  // axi slave
  task automatic memory_side();
    int eligible[$];

    // requests from the slice
    if (arvalid && arready) begin
      check(araddr[6:0] == 0 && arlen == LenExpected && arsize == SizeExpected && arburst == Incr,
            $sformatf("ar shape: addr %h len %0d size %0d burst %b", araddr, arlen, arsize, arburst
            ));
      check(arcache == 4'b0011 && arprot == 3'b000, "ar cache or prot");
      check(arid < AtomicIdBase && mshr_busy.exists(int'(arid)), $sformatf(
            "arid %0d not an outstanding read", arid));
      for (int b = 0; b <= LenExpected; b++) begin
        read_beat_t beat;
        beat = '{
            arid,
            random_data(),
            ($urandom_range(15) == 0) ? RespSlverr : RespOkay,
            b == LenExpected,
            cycle + $urandom_range(2, 20) + b
        };
        read_pending.push_back(beat);
        read_beats_expected.push_back(beat);
      end
    end
    if (awvalid && awready) begin
      check(awcache == 4'b0011 && awprot == 3'b000, "aw cache or prot");
      if (awid >= AtomicIdBase && (aw_queue.size() > 0 || w_queue.size() > 0)) begin
        atomic_behind_write++;
      end
      if (awid >= AtomicIdBase) atomic_waiting--;
      else write_waiting--;
      // a write address still at the mshr port waits as well
      if ((awid >= AtomicIdBase) ? (write_waiting > 0 || aw_valid) : atomic_waiting > 0) begin
        same_source_run = (last_source_atomic == (awid >= AtomicIdBase)) ? same_source_run + 1 : 1;
        if (same_source_run > longest_run) longest_run = same_source_run;
      end else begin
        same_source_run = 0;
      end
      last_source_atomic = awid >= AtomicIdBase;
      aw_queue.push_back('{awid, awaddr, awlen, awsize, awburst, awatop});
    end
    if (wvalid && wready) w_queue.push_back('{wdata, wstrb, wlast});
    if (awvalid && !awready) aw_stalls++;
    if (wvalid && !wready) w_stalls++;
    pair_writes();

    // rready is high exactly while the read slice has room, whatever the beat, so an atomic
    // beat is refused only while the slice is full
    check(rready == (slice_live && read_slice_count < ReadSliceDepth), $sformatf(
          "rready %0d with %0d of %0d fill beats in the read slice",
          rready,
          read_slice_count,
          ReadSliceDepth
          ));
    check(r_valid == (read_slice_count > 0), $sformatf(
          "r_valid %0d with %0d fill beats in the read slice", r_valid, read_slice_count));
    if (rvalid && rid >= AtomicIdBase) begin
      if (!rready) begin
        atomic_refused = 1;
      end else if (atomic_refused) begin
        atomic_beat_held_full++;
        atomic_refused = 0;
      end
    end
    read_slice_count += int'(rvalid && rready && rid < AtomicIdBase) - int'(r_valid && r_ready);
    if (rvalid && rready) begin
      if (rid >= AtomicIdBase) begin
        int id;
        id = int'(rid) - AtomicIdBase;
        check(atomic_expect.exists(id), "read beat of an unknown atomic");
        atomic_expect[id].read_seen  = 1;
        atomic_expect[id].read_cycle = cycle;
      end
    end
    if (!rvalid || rready) begin
      rvalid <= 1'b0;
      eligible.delete();
      foreach (read_pending[i]) begin
        bit earlier;
        earlier = 0;
        for (int j = 0; j < i; j++) if (read_pending[j].id == read_pending[i].id) earlier = 1;
        if (!earlier && read_pending[i].due <= cycle &&
            !(atomic_hold && read_pending[i].id >= AtomicIdBase) &&
            !(fill_beats_allowed == 0 && read_pending[i].id < AtomicIdBase)) begin
          eligible.push_back(i);
        end
      end
      if (eligible.size() > 0 && $urandom_range(3) != 0) begin
        int pick;
        pick = eligible[$urandom_range(eligible.size()-1)];
        read_presented = read_pending[pick];
        read_pending.delete(pick);
        if (read_presented.id < AtomicIdBase && fill_beats_allowed > 0) fill_beats_allowed--;
        rvalid <= 1'b1;
        rid <= read_presented.id;
        rdata <= read_presented.data;
        rresp <= read_presented.resp;
        rlast <= read_presented.last;
      end
    end

    // write responses, never refused out of reset
    if (bvalid) begin
      check(bready, "bready low");
      if (bid >= AtomicIdBase) begin
        int id;
        id = int'(bid) - AtomicIdBase;
        check(atomic_expect.exists(id), "write response of an unknown atomic");
        atomic_expect[id].response_seen  = 1;
        atomic_expect[id].response_cycle = cycle;
      end else if (write_expect.exists(int'(bid))) begin
        write_expect[int'(bid)].response_sent = 1;
      end else begin
        check(0, $sformatf("write response %0d without a write", bid));
      end
    end
    bvalid <= 1'b0;
    eligible.delete();
    foreach (response_pending[i]) begin
      if (response_pending[i].due <= cycle &&
          !(atomic_hold && response_pending[i].id >= AtomicIdBase)) begin
        eligible.push_back(i);
      end
    end
    if (eligible.size() > 0 && $urandom_range(3) != 0) begin
      int pick;
      pick = eligible[$urandom_range(eligible.size()-1)];
      response_presented = response_pending[pick];
      response_pending.delete(pick);
      bvalid <= 1'b1;
      bid <= response_presented.id;
      bresp <= response_presented.resp;
    end

    awready <= $urandom_range(99) < aw_ready_percent;
    wready  <= $urandom_range(99) < w_ready_percent;
    arready <= $urandom_range(99) < ar_ready_percent;
  endtask

  // mshr side: checks of what the slice hands back
  task automatic mshr_returns();
    if (r_valid && r_ready) begin
      int found;
      found = -1;
      foreach (read_beats_expected[i]) begin
        if (read_beats_expected[i].id == r_id) begin
          found = i;
          break;
        end
      end
      check(r_id < AtomicIdBase, $sformatf("atomic read beat %0d reached the mshr", r_id));
      if (found < 0) begin
        check(0, $sformatf("read beat for id %0d not expected", r_id));
      end else begin
        read_beat_t wanted;
        wanted = read_beats_expected[found];
        check(r_data == wanted.data && r_resp == wanted.resp && r_last == wanted.last, $sformatf(
              "read beat of id %0d", r_id));
        if (wanted.last) begin
          mshr_busy.delete(int'(r_id));
          reads_done++;
        end
        read_beats_expected.delete(found);
      end
    end
    if (b_valid) begin
      check(b_id < AtomicIdBase, $sformatf("atomic response %0d reached the mshr", b_id));
      if (!write_expect.exists(int'(b_id)) || !write_expect[int'(b_id)].response_sent) begin
        check(0, $sformatf("b port id %0d without a response on axi", b_id));
      end else begin
        check(b_resp == write_expect[int'(b_id)].resp, $sformatf("b port resp of id %0d", b_id));
        if (b_resp[1]) write_response_errors++;
        write_expect.delete(int'(b_id));
        tracker_busy.delete(int'(b_id));
      end
    end
    if (amo_done_valid) begin
      int id;
      id = int'(amo_done_id);
      if (!atomic_expect.exists(id)) begin
        check(0, $sformatf("completion of atomic %0d not in flight", id));
      end else begin
        atomic_job_t job;
        bit fault;
        job   = atomic_expect[id];
        fault = job.fault != FaultNone;
        check(job.executed && job.read_seen && job.response_seen, $sformatf(
              "atomic %0d completed before its read beat and response", id));
        check(amo_done_error == fault, $sformatf(
              "atomic %0d error %0d, expected %0d", id, amo_done_error, fault));
        if (!fault) begin
          check(amo_done_data == job.old, $sformatf(
                "atomic %0d %s size %0d at %h: old value %h, expected %h",
                id,
                job.op.name(),
                job.size,
                job.addr,
                amo_done_data,
                job.old
                ));
        end
        if (job.fault == FaultRead) read_faults++;
        if (job.fault == FaultResponse) response_faults++;
        if (job.read_cycle < job.response_cycle) read_first++;
        else if (job.read_cycle > job.response_cycle) response_first++;
        else together++;
        atomic_expect.delete(id);
        mshr_busy.delete(id);
        atomic_line_busy.delete(job.addr & ~48'h7f);
        atomics_done++;
      end
    end
  endtask

  // mshr side: requests
  task automatic mshr_requests();
    if (ar_valid && ar_ready) void'(read_jobs.pop_front());
    if (!ar_valid || ar_ready) begin
      ar_valid <= 1'b0;
      if (read_jobs.size() > 0 && $urandom_range(99) < valid_percent) begin
        ar_valid <= 1'b1;
        ar_id <= AxiIdWidth'(read_jobs[0]);
        ar_line <= LineAddrWidth'({$urandom, $urandom});
      end
    end

    if (aw_valid && !aw_ready) mshr_aw_stalls++;
    if (aw_valid && aw_ready) begin
      void'(aw_jobs.pop_front());
      write_waiting++;
    end
    if (!aw_valid || aw_ready) begin
      aw_valid <= 1'b0;
      if (aw_jobs.size() > 0 && !aw_hold && $urandom_range(99) < valid_percent) begin
        aw_valid <= 1'b1;
        aw_id <= AxiIdWidth'(aw_jobs[0].id);
        aw_line <= aw_jobs[0].line;
        aw_sector <= aw_jobs[0].sector;
        aw_sector_index <= SectorIdxWidth'(aw_jobs[0].sector_index);
      end
    end

    if (w_valid && !w_ready) mshr_w_stalls++;
    if (w_valid && w_ready) begin
      w_beat++;
      if (w_beat == w_jobs[0].beats) begin
        void'(w_jobs.pop_front());
        w_beat = 0;
      end
    end
    if (!w_valid || w_ready) begin
      w_valid <= 1'b0;
      if (w_jobs.size() > 0 && !w_hold && $urandom_range(99) < valid_percent) begin
        w_valid <= 1'b1;
        w_data  <= w_jobs[0].data[w_beat];
        w_strb  <= w_jobs[0].strb[w_beat];
        w_last  <= w_beat == w_jobs[0].beats - 1;
      end
    end

    if (amo_valid && !amo_ready) atomic_stalls++;
    if (amo_valid && amo_ready) begin
      atomic_job_t job;
      job = atomic_jobs.pop_front();
      check(atomic_expect.num() < AtomicSlots, "more atomics in flight than the table holds");
      atomic_expect[job.id] = job;
      atomic_waiting++;
    end
    if (!amo_valid || amo_ready) begin
      amo_valid <= 1'b0;
      if (atomic_jobs.size() > 0 && $urandom_range(99) < valid_percent) begin
        amo_valid <= 1'b1;
        amo_id <= MshrIdWidth'(atomic_jobs[0].id);
        amo_addr <= atomic_jobs[0].addr;
        amo_op <= atomic_jobs[0].op;
        amo_size <= atomic_jobs[0].size;
        amo_operand <= atomic_jobs[0].operand;
        amo_compare <= atomic_jobs[0].compare;
      end
    end

    r_ready <= $urandom_range(99) < r_ready_percent;
  endtask

  function automatic void drive_idle();
    {ar_valid, aw_valid, w_valid, amo_valid, r_ready} <= '0;
    {awready, wready, arready, bvalid, rvalid} <= '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !model_on) begin
      if (!rst_n) drive_idle();
    end else begin
      mshr_returns();
      memory_side();
      mshr_requests();
    end
    slice_live = rst_n;
    cycle++;
  end

  // every valid and ready output of the slice low
  function automatic bit quiet();
    return !awvalid && !wvalid && !arvalid && !rready && !bready && !r_valid && !b_valid &&
        !amo_done_valid && !amo_ready && !aw_ready && !w_ready && !ar_ready;
  endfunction

  task automatic wait_idle(int limit, string phase);
    int waited;
    waited = 0;
    while (!model_idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(model_idle(), $sformatf(
          "%s: not drained after %0d cycles (reads %0d, writes %0d, atomics %0d)",
          phase,
          limit,
          read_beats_expected.size(),
          write_expect.num(),
          atomic_expect.num()
          ));
    repeat (4) @(negedge clk);
  endtask

  task automatic set_ready(int aw_percent, int w_percent, int ar_percent, int r_percent, int valid);
    aw_ready_percent = aw_percent;
    w_ready_percent = w_percent;
    ar_ready_percent = ar_percent;
    r_ready_percent = r_percent;
    valid_percent = valid;
  endtask

  localparam logic [11:0] Unmapped[5] = '{12'h038, 12'h080, 12'h0fc, 12'h130, 12'hffc};

  initial begin
    logic [31:0] data;
    logic error;
    int seed;
    seed = -1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    errors = 0;
    cycle = 0;
    model_on = 0;
    model_clear();
    {aw_hold, w_hold, atomic_hold} = '0;
    fill_beats_allowed = -1;
    slice_live = 0;
    set_ready(100, 100, 100, 100, 100);
    {ar_valid, aw_valid, w_valid, amo_valid, r_ready, psel, penable, pwrite} = '0;
    {awready, wready, arready, bvalid, rvalid} = '0;
    {ar_id, ar_line, aw_id, aw_line, aw_sector, aw_sector_index} = '0;
    {w_data, w_strb, w_last, paddr, pwdata} = '0;
    {amo_id, amo_addr, amo_operand, amo_compare} = '0;
    amo_op = AmoAdd;
    amo_size = AmoSize32;
    {bid, bresp, rid, rdata, rresp, rlast} = '0;
    events = '0;
    error_line = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(!pready && !ar_ready && !rready && !bready && !irq, "ready or irq in reset");
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    // reset values
    read_expect(12'h000, 32'h4258_4c32, "ID");
    read_expect(12'h004, BuildExpected, "BUILD");
    read_expect(12'h020, 32'd1, "POLICY");
    read_expect(12'h024, 32'd2, "THRESHOLD");
    read_expect(12'h028, 32'd65536, "EPOCH_LENGTH");
    read_expect(12'h02c, 32'd256, "BUDGET");
    read_expect(12'h030, 32'd256, "WINDOW");
    read_expect(12'h034, 32'd4, "LOW_MARK");
    read_expect(12'h048, 32'd12, "FORCED_SIZE(0)");
    read_expect(12'h07c, 32'd0, "FORCED_CTRL(3)");
    read_expect(12'h00c, 32'd1, "STATUS");

    // unmapped addresses
    foreach (Unmapped[i]) begin
      logic [11:0] address;
      address = Unmapped[i];
      apb(0, address, 0, data, error);
      check(error && data == 0, $sformatf("unmapped %03x", address));
    end

    // read-write registers and ignored writes
    write(12'h020, 32'd2);
    write(12'h020, 32'd3);
    read_expect(12'h020, 32'd2, "POLICY after a write of 3");
    check(policy == 2'd2, "policy output");
    write(12'h000, 32'h0);
    read_expect(12'h000, 32'h4258_4c32, "ID after a write");
    write(12'h02c, 32'd0);
    read_expect(12'h02c, 32'd0, "BUDGET written 0");
    check(budget == 16'd1, "budget output of 0 acts as 1");
    write(12'h044 + 12'h010, 32'h0000_beef);
    write(12'h040 + 12'h010, 32'hffff_ffff);
    write(12'h048 + 12'h010, 32'd60);
    write(12'h04c + 12'h010, 32'd3);
    read_expect(12'h040 + 12'h010, 32'hffff_f000, "FORCED_BASE_LO(1)");
    read_expect(12'h048 + 12'h010, 32'd60, "FORCED_SIZE(1)");
    check(forced_size[1] == 6'd48 && forced_enable[1] && forced_mode[1] == ModeExclusive,
          "forced window outputs");
    check(forced_base[1] == {16'hbeef, 20'hfffff}, "forced base output");

    // counters, with the high half read through the snapshot
    pulse('{hit: 1, default: 0}, 5);
    pulse('{miss: 1, writeback: 1, default: 0}, 3);
    read_expect(12'h100, 32'd5, "hits");
    read_expect(12'h104, 32'd0, "hits high");
    read_expect(12'h108, 32'd3, "misses");
    read_expect(12'h128, 32'd3, "write-backs");
    read_expect(12'h110, 32'd0, "back-invalidations");
    write(12'h008, 32'd1);
    read_expect(12'h100, 32'd0, "hits after clear");

    // error status, address, interrupt
    error_line = 41'h1_2345_6789;
    pulse('{writeback_error: 1, default: 0}, 2);
    error_line = 41'h7;
    pulse('{fill_error: 1, default: 0}, 1);
    read_expect(12'h010, 32'h0002_0003, "ERR_STATUS");
    read_expect(12'h018, 32'ha2b3_c480, "ERR_ADDR_LO");
    read_expect(12'h01c, 32'h0000_0091, "ERR_ADDR_HI");
    check(!irq, "irq while disabled");
    write(12'h014, 32'd2);
    @(posedge clk);
    #1 check(irq, "irq on an enabled fill error");
    write(12'h010, 32'd2);
    @(posedge clk);
    #1 check(!irq, "irq after clearing the fill error");
    read_expect(12'h010, 32'h0002_0001, "ERR_STATUS after clearing bit 1");
    write(12'h010, 32'd1);
    read_expect(12'h010, 32'h0, "ERR_STATUS after clearing bit 0");

    @(negedge clk);
    model_on = 1;

    // write-throughs of every sector: random, full and empty strobes
    for (int s = 0; s < Sectors; s++) begin
      void'(new_write(1, s, 0, RespOkay));
      void'(new_write(1, s, 1, RespOkay));
      void'(new_write(1, s, 2, RespOkay));
    end
    void'(new_write(1, 2, 0, RespSlverr));
    void'(new_write(0, 0, 3, RespOkay));
    void'(new_write(0, 0, 3, RespDecerr));
    wait_idle(2000, "write-throughs");

    // every atomic operation and size in every lane of the bus
    for (int op = AmoAdd; op <= AmoCas; op++) begin
      for (int size = 0; size < 2; size++) begin
        for (int word = 0; word < BusBytes / 4; word += size + 1) begin
          while (!new_atomic(
              amo_op_e'(op), amo_size_e'(size), word, (word + op) % 4, FaultNone, word % 2 == 0
          )) begin
            @(negedge clk);
          end
          while (atomic_jobs.size() > 2) @(negedge clk);
        end
      end
    end
    wait_idle(4000, "atomics in every lane");

    // responses in both orders, with errors on r and on b
    foreach (Unmapped[i]) begin
      void'(new_atomic(AmoAdd, AmoSize64, 0, OrderReadFirst, FaultRead, 0));
      void'(new_atomic(AmoCas, AmoSize32, 1, OrderResponseFirst, FaultRead, 1));
      void'(new_atomic(AmoOr, AmoSize32, 3, OrderReadFirst, FaultResponse, 0));
      void'(new_atomic(AmoExch, AmoSize64, 2, OrderResponseFirst, FaultResponse, 0));
      void'(new_atomic(AmoMin, AmoSize32, 2, OrderTogether, FaultBoth, 0));
      wait_idle(2000, "atomic errors");
    end

    // the w beats of an atomic wait for the write-back issued before it
    w_hold = 1;
    void'(new_write(0, 0, 1, RespOkay));
    void'(new_atomic(AmoXor, AmoSize32, 1, OrderAny, FaultNone, 0));
    void'(new_write(1, 3, 0, RespOkay));
    void'(new_atomic(AmoCas, AmoSize64, 2, OrderAny, FaultNone, 1));
    repeat (40) @(negedge clk);
    check(w_queue.size() == 0, "w beats on axi ahead of the write-back");
    check(aw_queue.size() >= 2, "write addresses did not run ahead of their data");
    w_hold = 0;
    wait_idle(2000, "w order");

    // w beats of the mshr wait for their write address
    aw_hold = 1;
    void'(new_write(1, 1, 0, RespOkay));
    repeat (20) @(negedge clk);
    check(!w_ready && w_queue.size() == 0, "w beat taken before its write address");
    aw_hold = 0;
    wait_idle(2000, "w before aw");

    // a full atomic table holds back new atomics
    atomic_hold = 1;
    for (int i = 0; i < AtomicSlots + 2; i++) begin
      void'(new_atomic(amo_op_e'(i % 10), AmoSize32, i % (BusBytes / 4), OrderAny, FaultNone, 1));
    end
    repeat (60) @(negedge clk);
    check(atomic_expect.num() == AtomicSlots && !amo_ready && atomic_jobs.size() == 2, $sformatf(
          "%0d atomics in flight with the responses held", atomic_expect.num()));
    atomic_hold = 0;
    wait_idle(2000, "full atomic table");

    // an atomic read beat waits behind a full read slice and is taken once a fill beat leaves
    begin
      int held;
      int id;
      held = atomic_beat_held_full;
      set_ready(100, 100, 100, 0, 100);
      fill_beats_allowed = ReadSliceDepth;
      atomic_hold = 1;
      void'(new_read());
      void'(new_atomic(AmoAdd, AmoSize32, 0, OrderReadFirst, FaultNone, 0));
      id = atomic_jobs[0].id;
      repeat (80) @(negedge clk);
      check(read_slice_count == ReadSliceDepth && !rvalid, $sformatf(
            "%0d fill beats in the read slice with the mshr port held", read_slice_count));
      atomic_hold = 0;
      repeat (40) @(negedge clk);
      check(rvalid && rid == AxiIdWidth'(AtomicIdBase + id) && !rready, "atomic beat not held");
      check(atomic_expect.exists(id) && !atomic_expect[id].read_seen && !amo_done_valid,
            "atomic beat taken past a full read slice");
      set_ready(100, 100, 100, 100, 100);
      fill_beats_allowed = -1;
      wait_idle(2000, "atomic beat behind a full read slice");
      check(atomic_beat_held_full > held, "atomic beat held by the full read slice not counted");
    end

    // neither source of write addresses starves the other
    longest_run = 0;
    for (int i = 0; i < 24; i++) begin
      void'(new_write(1, i % Sectors, 1, RespOkay));
      if (i % 2 == 0)
        void'(new_atomic(AmoAdd, AmoSize32, i % (BusBytes / 4), OrderAny, FaultNone, 0));
    end
    wait_idle(2000, "write address turns");
    $display("longest run of one source while the other waited: %0d", longest_run);
    check(longest_run > 0 && longest_run <= 4, $sformatf(
          "%0d write addresses of one source in a row while the other waited", longest_run));

    // random mix with back-pressure everywhere
    set_ready(60, 50, 70, 40, 70);
    for (int n = 0; n < 600; n++) begin
      int kind;
      while (read_jobs.size() + aw_jobs.size() + atomic_jobs.size() > 6) @(negedge clk);
      kind = $urandom_range(99);
      if (kind < 30) begin
        void'(new_read());
      end else if (kind < 50) begin
        void'(new_write(0, 0, 3, ($urandom_range(9) == 0) ? RespSlverr : RespOkay));
      end else if (kind < 70) begin
        void'(new_write(
            1,
            $urandom_range(
                Sectors - 1
            ),
            $urandom_range(
                2
            ),
            ($urandom_range(
                9) == 0) ? RespDecerr : RespOkay
        ));
      end else begin
        amo_size_e size;
        size = amo_size_e'($urandom_range(1));
        void'(new_atomic(
            amo_op_e'($urandom_range(
                AmoCas
            )),
            size,
            $urandom_range(
                BusBytes / 4 - 1
            ),
            $urandom_range(
                3
            ),
            ($urandom_range(
                7
            ) == 0) ? $urandom_range(
                1, 3
            ) : FaultNone,
            $urandom_range(
                1)
        ));
      end
      if ($urandom_range(3) == 0) @(negedge clk);
    end
    wait_idle(20000, "random mix");

    // reset under traffic, then a request in the first cycle out of reset
    for (int n = 0; n < 12; n++) begin
      void'(new_read());
      void'(new_write(n % 2, n % Sectors, 0, RespOkay));
      void'(new_atomic(AmoAdd, AmoSize64, 0, OrderAny, FaultNone, 0));
    end
    repeat (25) @(negedge clk);
    rst_n = 1'b0;
    #1;
    check(quiet(), "valid or ready output during reset");
    model_clear();
    repeat (3) @(negedge clk);
    check(quiet(), "valid or ready output later in reset");
    set_ready(100, 100, 100, 100, 100);
    void'(new_atomic(AmoMaxU, AmoSize32, 1, OrderAny, FaultNone, 0));
    void'(new_write(1, 2, 0, RespOkay));
    void'(new_read());
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check(atomic_jobs.size() == 0 && aw_jobs.size() == 0 && read_jobs.size() == 0,
          "requests after reset not taken within two cycles");
    wait_idle(2000, "after reset");

    // coverage of the directed cases
    for (int op = AmoAdd; op <= AmoCas; op++) begin
      amo_op_e kind;
      kind = amo_op_e'(op);
      for (int size = 0; size < 2; size++) begin
        check(atomic_ops[op][size] >= 1, $sformatf("no %s of size %0d ran", kind.name(), size));
      end
    end
    for (int s = 0; s < Sectors; s++) begin
      check(sector_writes[s] >= 3, $sformatf(
            "sector %0d written through %0d times", s, sector_writes[s]));
    end
    check(compare_incr > 0 && compare_wrap > 0 && compare_hit > 0 && compare_miss > 0,
          "compare cases");
    check(read_first > 0 && response_first > 0 && together > 0, "response orders");
    check(read_faults > 0 && response_faults > 0 && write_response_errors > 0, "error cases");
    check(zero_mask_writes > 0 && line_writes > 0 && reads_done > 0, "write and read cases");
    check(aw_stalls > 0 && w_stalls > 0, "back-pressure on axi");
    check(mshr_aw_stalls > 0 && mshr_w_stalls > 0 && atomic_stalls > 0,
          "back-pressure to the mshr");
    check(atomic_behind_write > 0, "order cases");
    check(atomic_beat_held_full > 0, "no atomic read beat waited for the read slice");

    $display("reads %0d, line writes %0d, sector writes %0d %0d %0d %0d, atomics %0d", reads_done,
             line_writes, sector_writes[0], sector_writes[1], sector_writes[2], sector_writes[3],
             atomics_done);
    $display("compare incr %0d wrap %0d hit %0d miss %0d, r first %0d b first %0d together %0d",
             compare_incr, compare_wrap, compare_hit, compare_miss, read_first, response_first,
             together);
    $display("faults r %0d b %0d, stalls aw %0d w %0d mshr aw %0d w %0d amo %0d", read_faults,
             response_faults, aw_stalls, w_stalls, mshr_aw_stalls, mshr_w_stalls, atomic_stalls);
    $display("atomic aw behind a write %0d, atomic beat held by a full read slice %0d, errors %0d",
             atomic_behind_write, atomic_beat_held_full, errors);
    if (errors != 0) $fatal(1, "FAILED");
    $display("PASSED");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "FAILED: time-out");
  end

endmodule
