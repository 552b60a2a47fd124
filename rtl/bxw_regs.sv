module bxw_regs
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input logic clk_i,
    // disable iff in the assertions samples the reset as data
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // apb4 slave
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [            31:0] apb_pwdata_i,
    // verilator lint_off UNUSEDSIGNAL
    // every write writes the whole word
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [            31:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o,

    // status from the slice
    input events_t                     events_i,
    input logic    [LineAddrWidth-1:0] error_line_i,
    input logic                        init_done_i,

    // settings, with 0 already replaced by 1 and the window size clamped
    output logic       [                1:0] policy_o,
    output logic       [                5:0] threshold_o,
    output logic       [               31:0] epoch_length_o,
    output logic       [               15:0] budget_o,
    output logic       [               15:0] window_o,
    output logic       [               15:0] low_mark_o,
    output logic                             forced_enable_o[ForcedWindows],
    output line_mode_e                       forced_mode_o  [ForcedWindows],
    output logic       [RegionAddrWidth-1:0] forced_base_o  [ForcedWindows],
    output logic       [                5:0] forced_size_o  [ForcedWindows]
);

  localparam int unsigned WordIndexWidth = ApbAddrWidth - 2;
  localparam int unsigned HalfWidth = 32;
  localparam int unsigned StepWidth = SmIdWidth + 1;
  localparam int unsigned ErrorCountWidth = 16;
  localparam int unsigned IrqBits = 2;
  localparam int unsigned MinWindowLog = 12;
  localparam int unsigned MaxWindowLog = 48;
  localparam logic [1:0] PolicyInvalid = 2'd3;

  localparam logic [31:0] BuildValue = {
    8'd0, 4'($clog2(Cfg.AxiDataWidth / 8)), 4'($clog2(Cfg.Mshrs)), 8'(Cfg.Ways), 8'(Cfg.NumSm)
  };

  typedef logic [WordIndexWidth-1:0] word_t;

  // paddr[1:0] is ignored
  // verilator lint_off UNUSEDSIGNAL
  function automatic word_t word(logic [ApbAddrWidth-1:0] address);
    return address[ApbAddrWidth-1:2];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // access decode
  logic  access;
  logic  write;
  logic  read;
  logic  capture;
  logic  capture_read;
  word_t index;
  logic  ready_q;

  assign access = apb_psel_i && apb_penable_i && ready_q;
  assign write  = access && apb_pwrite_i;
  assign read   = access && !apb_pwrite_i;
  assign index  = word(apb_paddr_i);

  // the read data and the error are registered in the cycle before the access phase completes
  assign capture = apb_psel_i && !access;
  assign capture_read = capture && !apb_pwrite_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb_pready_o = ready_q;

  // the request ports open one cycle after the tag ram walk, and the flag
  // follows them
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  logic in_forced;
  logic [1:0] forced_index;
  logic [1:0] forced_word;
  logic in_counters;
  logic [2:0] counter_index;
  logic counter_high;

  always_comb begin
    in_forced = index >= word(RegForcedBase) &&
        index < word(RegForcedBase) + word_t'(ForcedWindows * ForcedWindowStride / 4);
    forced_index = 2'((index - word(RegForcedBase)) >> 2);
    forced_word = index[1:0];
    in_counters = index >= word(RegCounterBase) &&
        index < word(RegCounterBase) + word_t'(Counters * 2);
    counter_index = 3'((index - word(RegCounterBase)) >> 1);
    counter_high = index[0];
  end

  // configuration registers
  logic [1:0] policy_q;
  logic [5:0] threshold_q;
  logic [31:0] epoch_length_q;
  logic [15:0] budget_q;
  logic [15:0] window_q;
  logic [15:0] low_mark_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic [31:MinWindowLog] forced_base_low_q[ForcedWindows];
  logic [15:0] forced_base_high_q[ForcedWindows];
  logic [5:0] forced_size_q[ForcedWindows];
  logic [1:0] forced_ctrl_q[ForcedWindows];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_q <= 2'd1;
      threshold_q <= 6'd2;
      epoch_length_q <= 32'd65536;
      budget_q <= 16'd256;
      window_q <= 16'd256;
      low_mark_q <= 16'd4;
      irq_enable_q <= '0;
      for (int w = 0; w < ForcedWindows; w++) begin
        forced_base_low_q[w] <= '0;
        forced_base_high_q[w] <= '0;
        forced_size_q[w] <= 6'(MinWindowLog);
        forced_ctrl_q[w] <= '0;
      end
    end else if (write) begin
      if (index == word(RegPolicy) && apb_pwdata_i[1:0] != PolicyInvalid) begin
        policy_q <= apb_pwdata_i[1:0];
      end
      if (index == word(RegThreshold)) begin
        threshold_q <= apb_pwdata_i[5:0];
      end
      if (index == word(RegEpochLength)) begin
        epoch_length_q <= apb_pwdata_i;
      end
      if (index == word(RegBudget)) begin
        budget_q <= apb_pwdata_i[15:0];
      end
      if (index == word(RegWindow)) begin
        window_q <= apb_pwdata_i[15:0];
      end
      if (index == word(RegLowMark)) begin
        low_mark_q <= apb_pwdata_i[15:0];
      end
      if (index == word(RegIrqEnable)) begin
        irq_enable_q <= apb_pwdata_i[IrqBits-1:0];
      end
      if (in_forced) begin
        unique case (forced_word)
          2'd0: forced_base_low_q[forced_index] <= apb_pwdata_i[31:MinWindowLog];
          2'd1: forced_base_high_q[forced_index] <= apb_pwdata_i[15:0];
          2'd2: forced_size_q[forced_index] <= apb_pwdata_i[5:0];
          default: forced_ctrl_q[forced_index] <= apb_pwdata_i[1:0];
        endcase
      end
    end
  end

  // settings seen by the slice
  assign policy_o = policy_q;
  assign threshold_o = threshold_q;
  assign epoch_length_o = epoch_length_q == '0 ? 32'd1 : epoch_length_q;
  assign budget_o = budget_q == '0 ? 16'd1 : budget_q;
  assign window_o = window_q == '0 ? 16'd1 : window_q;
  assign low_mark_o = low_mark_q;

  for (genvar w = 0; w < ForcedWindows; w++) begin : g_forced
    assign forced_enable_o[w] = forced_ctrl_q[w][0];
    assign forced_mode_o[w]   = line_mode_e'(forced_ctrl_q[w][1]);
    assign forced_base_o[w]   = {forced_base_high_q[w], forced_base_low_q[w]};
    always_comb begin
      if (forced_size_q[w] < 6'(MinWindowLog)) begin
        forced_size_o[w] = 6'(MinWindowLog);
      end else if (forced_size_q[w] > 6'(MaxWindowLog)) begin
        forced_size_o[w] = 6'(MaxWindowLog);
      end else begin
        forced_size_o[w] = forced_size_q[w];
      end
    end
  end

  // error status and address
  logic wb_error_q;
  logic fill_error_q;
  logic [ErrorCountWidth-1:0] wb_error_count_q;
  logic [AddrWidth-1:0] error_address_q;
  logic clear_wb_error;
  logic clear_fill_error;
  logic status_left;
  logic irq_q;

  assign clear_wb_error = write && index == word(RegErrStatus) && apb_pwdata_i[0];
  assign clear_fill_error = write && index == word(RegErrStatus) && apb_pwdata_i[1];

  // an error in the cycle that clears the last status bit counts as the first error
  assign status_left = (wb_error_q && !clear_wb_error) || (fill_error_q && !clear_fill_error);

  // a new error in the cycle of a clear leaves its bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_error_q <= 1'b0;
      fill_error_q <= 1'b0;
      wb_error_count_q <= '0;
      error_address_q <= '0;
      irq_q <= 1'b0;
    end else begin
      wb_error_q   <= events_i.writeback_error || (wb_error_q && !clear_wb_error);
      fill_error_q <= events_i.fill_error || (fill_error_q && !clear_fill_error);
      if (clear_wb_error) begin
        wb_error_count_q <= ErrorCountWidth'(events_i.writeback_error);
      end else if (events_i.writeback_error && wb_error_count_q != '1) begin
        wb_error_count_q <= wb_error_count_q + 1'b1;
      end
      if ((events_i.writeback_error || events_i.fill_error) && !status_left) begin
        error_address_q <= {error_line_i, LineOffsetWidth'(0)};
      end
      irq_q <= |({fill_error_q, wb_error_q} & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // counters, with the event counts registered to keep the adds off the event logic
  logic [StepWidth-1:0] counter_step[Counters];
  logic [StepWidth-1:0] step_q[Counters];
  logic [HalfWidth-1:0] low_q[Counters];
  logic [HalfWidth-1:0] high_q[Counters];
  logic carry_q[Counters];
  logic [HalfWidth-1:0] snapshot_q[Counters];
  logic capture_q[Counters];
  logic [HalfWidth:0] low_sum[Counters];
  logic counter_clear;
  logic low_read[Counters];

  assign counter_step[0] = StepWidth'(events_i.hit);
  assign counter_step[1] = StepWidth'(events_i.miss);
  assign counter_step[2] = events_i.back_inv;
  assign counter_step[3] = StepWidth'(events_i.victim_kept);
  assign counter_step[4] = StepWidth'(events_i.victim_dropped);
  assign counter_step[5] = StepWidth'(events_i.writeback);
  assign counter_clear   = write && index == word(RegCtrl) && apb_pwdata_i[0];

  for (genvar i = 0; i < Counters; i++) begin : g_counter
    assign low_read[i] = capture_read && in_counters && !counter_high && counter_index == 3'(i);
    assign low_sum[i]  = {1'b0, low_q[i]} + (HalfWidth + 1)'(step_q[i]);

    // the carry out of the low half is registered, so the high half lags one cycle. the low half
    // of a COUNTER_LO read is registered at the end of its setup phase, which arms the snapshot.
    // the snapshot is taken from the high half at the end of the access phase, once the carry
    // pending at the setup phase has been added, so no setup phase can fall on that edge
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        step_q[i] <= '0;
        low_q[i] <= '0;
        carry_q[i] <= 1'b0;
        high_q[i] <= '0;
        capture_q[i] <= 1'b0;
        snapshot_q[i] <= '0;
      end else if (counter_clear) begin
        step_q[i] <= '0;
        low_q[i] <= '0;
        carry_q[i] <= 1'b0;
        high_q[i] <= '0;
        capture_q[i] <= 1'b0;
        snapshot_q[i] <= '0;
      end else begin
        step_q[i] <= counter_step[i];
        low_q[i] <= low_sum[i][HalfWidth-1:0];
        carry_q[i] <= low_sum[i][HalfWidth];
        high_q[i] <= high_q[i] + HalfWidth'(carry_q[i]);
        capture_q[i] <= low_read[i];
        if (capture_q[i]) begin
          snapshot_q[i] <= high_q[i];
        end
      end
    end
  end

  // read data and decode errors
  logic [31:0] read_data;
  logic mapped;

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    if (in_forced) begin
      unique case (forced_word)
        2'd0: read_data = {forced_base_low_q[forced_index], MinWindowLog'(0)};
        2'd1: read_data = 32'(forced_base_high_q[forced_index]);
        2'd2: read_data = 32'(forced_size_q[forced_index]);
        default: read_data = 32'(forced_ctrl_q[forced_index]);
      endcase
    end else if (in_counters) begin
      for (int i = 0; i < Counters; i++) begin
        if (counter_index == 3'(i)) begin
          read_data = counter_high ? snapshot_q[i] : low_q[i];
        end
      end
    end else begin
      unique case (index)
        word(RegId): read_data = IdValue;
        word(RegBuild): read_data = BuildValue;
        word(RegCtrl): read_data = '0;
        word(RegStatus): read_data = 32'(init_done_q);
        word(RegErrStatus): read_data = {wb_error_count_q, 14'd0, fill_error_q, wb_error_q};
        word(RegIrqEnable): read_data = 32'(irq_enable_q);
        word(RegErrAddrLo): read_data = error_address_q[31:0];
        word(RegErrAddrHi): read_data = 32'(error_address_q[AddrWidth-1:32]);
        word(RegPolicy): read_data = 32'(policy_q);
        word(RegThreshold): read_data = 32'(threshold_q);
        word(RegEpochLength): read_data = epoch_length_q;
        word(RegBudget): read_data = 32'(budget_q);
        word(RegWindow): read_data = 32'(window_q);
        word(RegLowMark): read_data = 32'(low_mark_q);
        default: mapped = 1'b0;
      endcase
    end
  end

  // registered read response
  logic [31:0] prdata_q;
  logic pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= capture_read && mapped ? read_data : '0;
      pslverr_q <= capture && !mapped;
    end
  end

  assign apb_prdata_o  = prdata_q;
  assign apb_pslverr_o = pslverr_q;

`ifndef SYNTHESIS
  // apb4 protocol seen at the slave
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_penable_i |-> apb_psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && !apb_penable_i |=> $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && (!apb_pwrite_i || $stable(
      apb_pwdata_i
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && apb_penable_i |=> !apb_penable_i);

  // zero wait states and errors only in the access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 apb_pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o |-> access);

  // no read data between transfers or in a write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_prdata_o != '0 |-> apb_psel_i && !apb_pwrite_i);

  // the registered response matches the address of the access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> apb_pslverr_o == !mapped);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read && mapped && $stable(read_data) |-> apb_prdata_o == read_data);

  // a setup phase completes in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture |=> access);

  // no COUNTER_HI read is registered on the edge that takes its snapshot
  for (genvar i = 0; i < Counters; i++) begin : g_snapshot_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        capture_q[i] |-> !(capture_read && in_counters && counter_high && counter_index == 3'(i)));
  end

  // at most one invalidation per sm and cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) events_i.back_inv <= StepWidth'(Cfg.NumSm));

  // the interrupt follows the enabled status one cycle later
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 irq_o == $past(
      |({fill_error_q, wb_error_q} & irq_enable_q)
  ));
`endif

endmodule
