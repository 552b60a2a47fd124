module tb_regs;
  import bxw_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned History = 8;
  localparam int unsigned Rounds = 4000;

  logic clk;
  logic rst_n;
  logic psel, penable, pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready, pslverr, irq;
  events_t events;
  logic [LineAddrWidth-1:0] error_line;
  logic wb_error_pulse = 0;
  logic [1:0] policy;
  logic [5:0] threshold;
  logic [31:0] epoch_length;
  logic [15:0] budget, window, low_mark;
  logic forced_enable[ForcedWindows];
  line_mode_e forced_mode[ForcedWindows];
  logic [RegionAddrWidth-1:0] forced_base[ForcedWindows];
  logic [5:0] forced_size[ForcedWindows];

  bxw_regs #(.Cfg(Cfg)) dut (
      .clk_i(clk), .rst_ni(rst_n),
      .apb_psel_i(psel), .apb_penable_i(penable), .apb_pwrite_i(pwrite), .apb_paddr_i(paddr),
      .apb_pwdata_i(pwdata), .apb_pstrb_i(4'hf), .apb_pprot_i(3'd0),
      .apb_prdata_o(prdata), .apb_pready_o(pready), .apb_pslverr_o(pslverr), .irq_o(irq),
      .events_i(events), .error_line_i(error_line), .init_done_i(1'b1),
      .policy_o(policy), .threshold_o(threshold), .epoch_length_o(epoch_length),
      .budget_o(budget), .window_o(window), .low_mark_o(low_mark),
      .forced_enable_o(forced_enable), .forced_mode_o(forced_mode),
      .forced_base_o(forced_base), .forced_size_o(forced_size));

  // independent 64-bit counts, one entry per cycle
  longint unsigned total[Counters];
  longint unsigned past[Counters][History];
  int errors = 0;
  int checked = 0;
  int carries_seen = 0;

  initial clk = 0;
  always #5 clk = ~clk;

  // random events, driven after each edge
  logic drive_events = 0;
  int focus = -1;
  always @(posedge clk) begin
    int unsigned step[Counters];
    for (int i = 0; i < Counters; i++) begin
      for (int h = History - 1; h > 0; h--) past[i][h] = past[i][h-1];
      past[i][0] = total[i];
    end
    #1;
    step[0] = drive_events ? $urandom_range(1) : 0;
    step[1] = drive_events ? $urandom_range(1) : 0;
    step[2] = drive_events ? $urandom_range(Cfg.NumSm) : 0;
    step[3] = drive_events ? $urandom_range(1) : 0;
    step[4] = drive_events ? $urandom_range(1) : 0;
    step[5] = drive_events ? $urandom_range(1) : 0;
    events = '0;
    events.hit = step[0][0];
    events.miss = step[1][0];
    events.back_inv = (SmIdWidth + 1)'(step[2]);
    events.victim_kept = step[3][0];
    events.victim_dropped = step[4][0];
    events.writeback = step[5][0];
    if (focus >= 0) begin
      for (int i = 0; i < Counters; i++) step[i] = drive_events && i == focus ? 1 : 0;
      events = '0;
      events.hit = step[0][0];
      events.miss = step[1][0];
      events.back_inv = (SmIdWidth + 1)'(step[2]);
      events.victim_kept = step[3][0];
      events.victim_dropped = step[4][0];
      events.writeback = step[5][0];
    end
    for (int i = 0; i < Counters; i++) total[i] += step[i];
    events.writeback_error = wb_error_pulse;
  end

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] value);
    psel = 1; penable = 0; pwrite = write; paddr = addr; pwdata = data;
    @(posedge clk); #2;
    penable = 1;
    @(negedge clk);
    if (!pready) begin $display("ERROR pready low"); errors++; end
    value = prdata;
    @(posedge clk); #2;
    psel = 0; penable = 0; pwrite = 0;
  endtask

  // the read value must be one that the counter held in the last few cycles
  task automatic read_counter(input int i, input int gap);
    logic [31:0] low, high, unused;
    longint unsigned window_past[History];
    longint unsigned value;
    bit found = 0;
    apb(0, 12'(RegCounterBase + 8 * i), 0, low);
    for (int h = 0; h < History; h++) window_past[h] = past[i][h];
    repeat (gap) begin
      apb(0, 12'(RegCounterBase + 8 * ((i + 1) % Counters)), 0, unused);
    end
    apb(0, 12'(RegCounterBase + 8 * i + 4), 0, high);
    value = {high, low};
    for (int h = 0; h < History; h++) if (window_past[h] == value) found = 1;
    checked++;
    if (!found) begin
      errors++;
      $display("ERROR counter %0d read %016x, recent values %016x .. %016x", i, value,
               window_past[History-1], window_past[0]);
    end
  endtask

  // white-box: start every counter just below a carry so that the split is exercised
  task automatic preload(input int distance);
    drive_events = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    for (int i = 0; i < Counters; i++) begin
      logic [31:0] high, low;
      high = $urandom_range(3) == 0 ? 32'hffff_ffff : $urandom;
      low = 32'hffff_ffff - distance;
      dut.low_q[i] = low;
      dut.high_q[i] = high;
      
      total[i] = {high, low};
      for (int h = 0; h < History; h++) past[i][h] = total[i];
    end
    @(posedge clk);
    #2 drive_events = 1;
  endtask

  initial begin
    logic [31:0] unused;
    psel = 0; penable = 0; pwrite = 0; paddr = 0; pwdata = 0; events = '0;
    for (int i = 0; i < Counters; i++) begin
      total[i] = 0;
      for (int h = 0; h < History; h++) past[i][h] = 0;
    end
    rst_n = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1;
    repeat (3) @(posedge clk);
    #2;
    drive_events = 1;
    for (int round = 0; round < Rounds; round++) begin
      if (round % 200 == 0) preload($urandom_range(400));
      read_counter($urandom_range(Counters - 1), $urandom_range(2));
      if ($urandom_range(7) == 0) repeat ($urandom_range(5)) @(posedge clk);
    end

    // one counter stepping by one, read in every phase around its carry
    for (int round = 0; round < Rounds; round++) begin
      focus = $urandom_range(Counters - 1);
      preload($urandom_range(3));
      repeat ($urandom_range(2)) @(posedge clk);
      #2 read_counter(focus, 0);
    end

    // write-back error count saturates, and the first error after a clear loads ERR_ADDR
    begin
      logic [31:0] value;
      drive_events = 0;
      focus = -1;
      repeat (3) @(posedge clk);
      #2 apb(1, RegErrStatus, 32'h3, value);
      error_line = 41'h1234567;
      wb_error_pulse = 1;
      repeat (70000) @(posedge clk);
      #2 wb_error_pulse = 0;
      error_line = 41'h7654321;
      apb(0, RegErrStatus, 0, value);
      if (value != 32'hffff_0001) begin errors++; $display("ERROR ERR_STATUS %08x after 70000 errors", value); end
      apb(0, RegErrAddrLo, 0, value);
      if (value != 32'(41'h1234567 << 7)) begin errors++; $display("ERROR ERR_ADDR_LO %08x", value); end
      // an error in the access cycle of the clear of the last bit
      psel = 1; penable = 0; pwrite = 1; paddr = RegErrStatus; pwdata = 32'h1;
      wb_error_pulse = 1;
      @(posedge clk); #2;
      penable = 1;
      wb_error_pulse = 0;
      @(posedge clk); #2;
      psel = 0; penable = 0; pwrite = 0;
      apb(0, RegErrStatus, 0, value);
      if (value != 32'h0001_0001) begin errors++; $display("ERROR ERR_STATUS %08x after clear with error", value); end
      apb(0, RegErrAddrLo, 0, value);
      if (value != 32'(41'h7654321 << 7)) begin errors++; $display("ERROR ERR_ADDR_LO %08x after clear with error", value); end
    end
    $display("DONE %0d reads checked, %0d errors", checked, errors);
    if (errors != 0) $error("counter check failed");
    else $display("tb_regs: PASS");
    $finish;
  end
endmodule
