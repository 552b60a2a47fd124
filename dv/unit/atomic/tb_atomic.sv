module tb_atomic;
  import bxw_pkg::*;
  import atomic_reference::*;

  localparam int unsigned RandomFloatCases = 120000;
  localparam int unsigned RandomIntegerCases = 40000;
  localparam int unsigned FaddLatency = 2;

  logic clk;
  logic rst_n;

  logic valid;
  amo_op_e op;
  amo_size_e size;
  logic [ByteIdxWidth-1:0] offset;
  logic [63:0] operand;
  logic [63:0] compare;
  logic [SectorBits-1:0] sector;
  logic [63:0] old;
  logic [SectorBytes-1:0] mask;
  logic [SectorBits-1:0] data;
  logic fadd_valid;
  logic [SectorBytes-1:0] fadd_mask;
  logic [SectorBits-1:0] fadd_data;

  bxw_atomic dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (valid),
      .op_i        (op),
      .size_i      (size),
      .offset_i    (offset),
      .operand_i   (operand),
      .compare_i   (compare),
      .sector_i    (sector),
      .old_o       (old),
      .mask_o      (mask),
      .data_o      (data),
      .fadd_valid_o(fadd_valid),
      .fadd_mask_o (fadd_mask),
      .fadd_data_o (fadd_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  typedef struct {
    int unsigned due;
    int lane;
    logic [SectorBits-1:0] sector;
    int unsigned a;
    int unsigned b;
  } pending_t;

  pending_t pending[$];
  int unsigned cycle;
  int errors;
  int integer_checks;
  int float_checks;
  int cas_misses;
  int float_kinds[5];
  int lane_hits[2][8];
  int op_hits[11][2];

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic logic [SectorBits-1:0] merge(
      logic [SectorBits-1:0] base, logic [SectorBytes-1:0] byte_mask, logic [SectorBits-1:0] bytes);
    for (int b = 0; b < SectorBytes; b++) begin
      if (byte_mask[b]) base[8*b+:8] = bytes[8*b+:8];
    end
    return base;
  endfunction

  function automatic logic [SectorBits-1:0] random_sector();
    logic [SectorBits-1:0] value;
    for (int w = 0; w < SectorBits / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // operand patterns
  longint unsigned integer_corners[] = '{
      64'h0,
      64'h1,
      64'h2,
      64'hffff_ffff_ffff_ffff,
      64'hffff_ffff_ffff_fffe,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'hffff_ffff_0000_0000,
      64'h7fff_ffff_8000_0000,
      64'h5555_5555_5555_5555,
      64'haaaa_aaaa_aaaa_aaaa
  };

  function automatic longint unsigned integer_value();
    if ($urandom_range(2) == 0) return integer_corners[$urandom_range(integer_corners.size()-1)];
    return {$urandom, $urandom};
  endfunction

  int unsigned float_corners[] = '{
      32'h0000_0000,  // +0
      32'h8000_0000,  // -0
      32'h0000_0001,  // smallest subnormal
      32'h8000_0001,
      32'h0000_0002,
      32'h0040_0000,
      32'h007f_ffff,  // largest subnormal
      32'h807f_ffff,
      32'h0080_0000,  // smallest normal
      32'h8080_0000,
      32'h0080_0001,
      32'h0100_0000,
      32'h3f80_0000,  // 1.0
      32'hbf80_0000,
      32'h3f80_0001,
      32'hbf80_0001,
      32'h3fc0_0000,  // 1.5
      32'h3fff_ffff,
      32'h4000_0000,
      32'h3380_0000,  // 2^-24, half an ulp of 1.0
      32'h3400_0000,
      32'hb380_0000,
      32'h3380_0001,
      32'h4b80_0000,  // 2^24
      32'h4b7f_ffff,
      32'h7f7f_ffff,  // largest finite
      32'hff7f_ffff,
      32'h7f7f_fffe,
      32'h7300_0000,  // half an ulp of the largest finite
      32'h7280_0000,
      32'h7f00_0000,
      32'h7f80_0000,  // infinities
      32'hff80_0000,
      32'h7fc0_0000,  // nans
      32'h7f80_0001,
      32'hffc0_0000,
      32'hffff_ffff,
      32'h7fbf_ffff,
      32'h0180_0000,
      32'h8180_0000
  };

  // float operands drawn by class
  function automatic void float_pair(int kind, output int unsigned a, output int unsigned b);
    int unsigned exponent;
    a = $urandom;
    b = $urandom;
    case (kind)
      0: ;  // any bits
      1: begin  // subnormals and the smallest normals
        a[30:23] = 8'($urandom_range(2));
        b[30:23] = 8'($urandom_range(2));
      end
      2: begin  // cancellation, equal or neighbouring exponents and opposite signs
        b[31] = !a[31];
        b[30:23] = 8'(int'(a[30:23]) + $urandom_range(2) - 1);
        if ($urandom_range(1)) b[22:0] = a[22:0] ^ 23'($urandom_range(255));
        if ($urandom_range(3) == 0) b = a ^ 32'h8000_0000;
      end
      3: begin  // exponent differences around the significand width
        exponent = $urandom_range(40, 200);
        a[30:23] = 8'(exponent);
        b[30:23] = 8'(exponent - $urandom_range(40));
      end
      4: begin  // exact ties and near ties: short fractions half an ulp apart
        exponent = $urandom_range(30, 220);
        a[30:23] = 8'(exponent);
        b[30:23] = 8'(exponent - $urandom_range(22, 26));
        b[22:0]  = b[22:0] & (23'h7f_ffff << $urandom_range(23));
      end
      5: begin  // near overflow
        a[30:23] = 8'($urandom_range(250, 254));
        b[30:23] = 8'($urandom_range(240, 254));
        b[31] = $urandom_range(3) == 0 ? !a[31] : a[31];
      end
      6: begin  // one corner operand
        if ($urandom_range(1)) a = float_corners[$urandom_range(float_corners.size()-1)];
        else b = float_corners[$urandom_range(float_corners.size()-1)];
      end
      default: begin  // large exponent differences
        a[30:23] = 8'($urandom_range(1, 254));
        b[30:23] = 8'($urandom_range(254));
      end
    endcase
    if ($urandom_range(1)) begin
      int unsigned swap;
      swap = a;
      a = b;
      b = swap;
    end
  endfunction

  // one atomic per cycle
  task automatic apply(amo_op_e kind, amo_size_e width, int lane, longint unsigned value,
                       longint unsigned argument, longint unsigned expected);
    logic [SectorBits-1:0] original;
    logic [SectorBits-1:0] updated;
    logic [SectorBits-1:0] produced;
    longint unsigned expected_old;
    bit writes;

    original = random_sector();
    if (width == AmoSize64) begin
      original[64*lane+:64] = value;
      expected_old = value;
    end else begin
      original[32*lane+:32] = value[31:0];
      expected_old = value[31:0];
    end

    valid   <= 1'b1;
    op      <= kind;
    size    <= width;
    offset  <= ByteIdxWidth'(width == AmoSize64 ? 8 * lane : 4 * lane);
    operand <= argument;
    compare <= expected;
    sector  <= original;
    #1;

    // old value, zero-extended for 32 bits
    if (old !== 64'(expected_old))
      fail($sformatf(
           "op %s size %0d lane %0d: old %h, expected %h",
           kind.name(),
           width,
           lane,
           old,
           expected_old
           ));

    // integer result as a masked write
    updated = original;
    if (width == AmoSize64) begin
      longint unsigned result;
      writes = reference64(kind, value, argument, expected, result);
      if (writes) updated[64*lane+:64] = result;
    end else begin
      int unsigned result;
      writes = reference32(kind, value[31:0], argument[31:0], expected[31:0], result);
      if (writes) updated[32*lane+:32] = result;
    end
    if (kind == AmoCas && !writes) cas_misses++;
    produced = merge(original, mask, data);
    if (produced !== updated)
      fail($sformatf(
           "op %s size %0d lane %0d value %h operand %h: sector %h, expected %h",
           kind.name(),
           width,
           lane,
           value,
           argument,
           produced,
           updated
           ));
    if (!writes && mask !== '0)
      fail($sformatf("op %s size %0d lane %0d writes mask %h", kind.name(), width, lane, mask));
    if (kind != AmoFadd) integer_checks++;
    lane_hits[width][lane]++;
    op_hits[kind][width]++;

    if (kind == AmoFadd) begin
      pending.push_back('{cycle + FaddLatency, lane, original, value[31:0], argument[31:0]});
    end
  endtask

  task automatic idle();
    valid <= 1'b0;
    op <= amo_op_e'($urandom_range(AmoFadd));
    sector <= random_sector();
    #1;
  endtask

  // fp results two cycles updated their start
  task automatic check_fadd();
    pending_t entry;
    logic [SectorBits-1:0] expected;
    int unsigned sum;
    while (pending.size() != 0 && pending[0].due < cycle) begin
      fail($sformatf("fp add due in cycle %0d never completed", pending[0].due));
      void'(pending.pop_front());
    end
    if (!fadd_valid) begin
      if (pending.size() != 0 && pending[0].due == cycle)
        fail($sformatf("fp add of %h and %h missing", pending[0].a, pending[0].b));
      return;
    end
    if (pending.size() == 0 || pending[0].due != cycle) begin
      fail("fp add result without a start");
      return;
    end
    entry = pending.pop_front();
    sum   = host_fadd(entry.a, entry.b);
    for (int k = 0; k < 5; k++) begin
      if (host_fadd_kind(entry.a, entry.b) & (1 << k)) float_kinds[k]++;
    end
    expected = entry.sector;
    expected[32*entry.lane+:32] = sum;
    if (merge(
            entry.sector, fadd_mask, fadd_data
        ) !== expected || fadd_mask !== SectorBytes'(4'hf) << (4 * entry.lane))
      fail($sformatf(
           "fp add %h + %h in lane %0d: mask %h data %h, expected %h",
           entry.a,
           entry.b,
           entry.lane,
           fadd_mask,
           fadd_data[32*entry.lane+:32],
           sum
           ));
    float_checks++;
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    #1;
    check_fadd();
  endtask

  task automatic float_case(int unsigned a, int unsigned b);
    apply(AmoFadd, AmoSize32, $urandom_range(7), a, b, '0);
    step();
  endtask

  task automatic integer_case(amo_op_e kind, amo_size_e width, int lane);
    longint unsigned value;
    longint unsigned argument;
    longint unsigned expected;
    value = integer_value();
    argument = integer_value();
    expected = $urandom_range(1) ? value : integer_value();
    if (width == AmoSize32 && $urandom_range(3) == 0) expected[63:32] = $urandom;
    apply(kind, width, lane, value, argument, expected);
    step();
  endtask

  initial begin
    int seed;
    amo_op_e kind;
    // +seed=N reseeds, otherwise the simulator's own seed stands
    seed = -1;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("seed %0d", seed);
    errors = 0;
    cycle = 0;
    integer_checks = 0;
    float_checks = 0;
    cas_misses = 0;
    valid = 1'b0;
    op = AmoAdd;
    size = AmoSize32;
    offset = '0;
    operand = '0;
    compare = '0;
    sector = '0;
    rst_n = 1'b0;

    if (host_float_usable() == 0) begin
      $display("FAIL: the host float addition does not round to nearest or flushes subnormals");
      $fatal(1, "host float model unusable");
    end

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    step();

    // every operation, size and lane
    for (int k = 0; k < AmoFadd; k++) begin
      kind = amo_op_e'(k);
      for (int width = 0; width < 2; width++) begin
        for (int lane = 0; lane < (width ? 4 : 8); lane++) begin
          repeat (40) integer_case(kind, amo_size_e'(width), lane);
        end
      end
    end
    for (int lane = 0; lane < 8; lane++) begin
      repeat (20) begin
        apply(AmoFadd, AmoSize32, lane, {$urandom, $urandom}, {$urandom, $urandom}, '0);
        step();
      end
    end

    // compare-and-swap on both sides of the compare
    for (int width = 0; width < 2; width++) begin
      repeat (200) begin
        longint unsigned value;
        value = integer_value();
        apply(AmoCas, amo_size_e'(width), $urandom_range(width ? 3 : 7), value, integer_value(),
              value);
        step();
        apply(AmoCas, amo_size_e'(width), $urandom_range(width ? 3 : 7), value, integer_value(),
              value ^ (64'h1 << $urandom_range(width ? 63 : 31)));
        step();
      end
    end

    // fp corner pairs, then in both orders with idle gaps
    foreach (float_corners[i]) begin
      foreach (float_corners[j]) float_case(float_corners[i], float_corners[j]);
    end
    foreach (float_corners[i]) begin
      foreach (float_corners[j]) begin
        float_case(float_corners[j], float_corners[i]);
        if ($urandom_range(3) == 0) begin
          idle();
          step();
        end
      end
    end

    // random fp by class
    for (int n = 0; n < RandomFloatCases; n++) begin
      int unsigned a;
      int unsigned b;
      float_pair(n % 8, a, b);
      float_case(a, b);
    end

    // mixed stream with idle cycles
    for (int n = 0; n < RandomIntegerCases; n++) begin
      if ($urandom_range(9) == 0) begin
        idle();
        step();
      end else if ($urandom_range(4) == 0) begin
        int unsigned a;
        int unsigned b;
        float_pair($urandom_range(7), a, b);
        float_case(a, b);
      end else begin
        int width;
        width = $urandom_range(1);
        integer_case(amo_op_e'($urandom_range(AmoCas)), amo_size_e'(width), $urandom_range(
                     width ? 3 : 7));
      end
    end

    // reset with fp adds in flight drops them
    apply(AmoFadd, AmoSize32, 0, 32'h3f80_0000, 32'h3f80_0000, '0);
    @(posedge clk);
    cycle++;
    #1 rst_n = 1'b0;
    valid <= 1'b0;
    pending.delete();
    #1;
    if (fadd_valid) fail("fp add result during reset");
    repeat (3) begin
      @(posedge clk);
      cycle++;
      #1;
      if (fadd_valid) fail("fp add result during reset");
    end
    rst_n = 1'b1;
    repeat (4) begin
      idle();
      step();
    end
    float_case(32'h3f80_0000, 32'h3f80_0000);
    idle();
    step();
    idle();
    step();

    valid <= 1'b0;
    repeat (FaddLatency + 1) step();
    if (pending.size() != 0) fail($sformatf("%0d fp adds never completed", pending.size()));

    for (int k = 0; k <= AmoFadd; k++) begin
      for (int width = 0; width < 2; width++) begin
        if (op_hits[k][width] == 0 && !(k == AmoFadd && width == 1))
          fail($sformatf("op %0d size %0d never checked", k, width));
      end
    end
    for (int lane = 0; lane < 8; lane++) begin
      if (lane_hits[0][lane] == 0 || (lane < 4 && lane_hits[1][lane] == 0))
        fail($sformatf("lane %0d never checked", lane));
    end
    if (float_checks < RandomFloatCases) fail($sformatf("only %0d fp adds checked", float_checks));
    if (cas_misses == 0) fail("no compare-and-swap missed");
    foreach (float_kinds[k]) begin
      if (float_kinds[k] < 20)
        fail($sformatf("fp case class %0d reached only %0d times", k, float_kinds[k]));
    end

    $display("integer checks %0d, fp add checks %0d, cas misses %0d, errors %0d", integer_checks,
             float_checks, cas_misses, errors);
    $display("fp results: subnormal %0d, overflow %0d, cancellation %0d, tie %0d, nan %0d",
             float_kinds[0], float_kinds[1], float_kinds[2], float_kinds[3], float_kinds[4]);
    if (errors != 0) begin
      $display("FAIL");
      $fatal(1, "%0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
