module binv_table_check
  import bxw_pkg::*;
  import bxw_formal_pkg::*;
#(
    // the job table alone, or the held responses with the job table as their environment
    parameter bit Held = 1'b0,
    localparam cfg_t Cfg = CfgFormal,
    localparam int unsigned NumSm = Cfg.NumSm,
    localparam int unsigned BudgetWidth = 16,
    localparam int unsigned TagWidth = line_tag_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [MaxSetIdWidth-1:0] victim_cam_set_i,
    input logic [TagWidth-1:0] victim_cam_tag_i,
    input logic [JobIdWidth-1:0] job_status_index_i,
    input logic [JobIdWidth-1:0] victim_status_index_i,
    input logic job_valid_i,
    input job_cmd_t job_cmd_i,
    input logic jobdone_ready_i,
    input logic held_valid_i,
    input logic [MaxHeldIdWidth-1:0] held_index_i,
    input logic [SmIdWidth-1:0] held_sm_i,
    input rsp_t held_rsp_i,
    input logic rsp_ready_i,
    input logic inv_credit_i[NumSm],
    input logic ack_valid_i[NumSm],
    input ack_t ack_i[NumSm],
    input logic [BudgetWidth-1:0] budget_i,
    input logic [BudgetWidth-1:0] window_i,
    input logic [BudgetWidth-1:0] low_mark_i,
    input logic [NumSm-1:0] refused_i,
    input logic [3:0] watch_slot_i
);

  localparam int unsigned Jobs = Cfg.Jobs;
  localparam int unsigned Slots = Cfg.HeldResps;
  localparam int unsigned JobIndexWidth = $clog2(Jobs);
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned LineBits = 2;
  // a freed index is offered again at the latest this many cycles after its free
  localparam int unsigned ReuseDelay = 5;

  logic job_cam_hit;
  logic [JobIdWidth-1:0] job_cam_index;
  logic victim_cam_hit;
  logic [JobIdWidth-1:0] victim_cam_index;
  job_status_t job_status;
  job_status_t victim_status;
  logic victim_counted;
  logic job_ok;
  logic [JobIdWidth-1:0] job_index;
  logic evict_job_ok;
  logic [MaxHeldIdWidth-1:0] held_index;
  logic read_hold_ok;
  logic target_hold_ok;
  logic job_done_valid;
  logic [JobIdWidth-1:0] job_done_index;
  logic jobdone_valid;
  op_t jobdone_op;
  logic rsp_valid;
  logic [SmIdWidth-1:0] rsp_sm;
  rsp_t rsp;
  logic credit_return;
  logic unblock;
  logic [NumSm-1:0] sm_admit;
  logic [NumSm-1:0] sm_admit2;
  logic sm_unblock;
  logic inv_valid[NumSm];
  inv_t inv[NumSm];
  logic low_budget;
  logic [SmIdWidth:0] back_inv_count;

  bxw_binv #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_cam_line_i       (job_cmd_i.line),
      .job_cam_hit_o        (job_cam_hit),
      .job_cam_index_o      (job_cam_index),
      .victim_cam_set_i     (victim_cam_set_i),
      .victim_cam_tag_i     (victim_cam_tag_i),
      .victim_cam_hit_o     (victim_cam_hit),
      .victim_cam_index_o   (victim_cam_index),
      .job_status_index_i   (job_status_index_i),
      .job_status_o         (job_status),
      .victim_status_index_i(victim_status_index_i),
      .victim_status_o      (victim_status),
      .victim_counted_o     (victim_counted),
      .job_ok_o             (job_ok),
      .job_index_o          (job_index),
      .evict_job_ok_o       (evict_job_ok),
      .held_index_o         (held_index),
      .read_hold_ok_o       (read_hold_ok),
      .target_hold_ok_o     (target_hold_ok),
      .job_valid_i          (job_valid_i),
      .job_cmd_i            (job_cmd_i),
      .job_done_valid_o     (job_done_valid),
      .job_done_index_o     (job_done_index),
      .jobdone_valid_o      (jobdone_valid),
      .jobdone_op_o         (jobdone_op),
      .jobdone_ready_i      (jobdone_ready_i),
      .held_valid_i         (held_valid_i),
      .held_index_i         (held_index_i),
      .held_sm_i            (held_sm_i),
      .held_rsp_i           (held_rsp_i),
      .rsp_valid_o          (rsp_valid),
      .rsp_sm_o             (rsp_sm),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready_i),
      .credit_return_o      (credit_return),
      .unblock_o            (unblock),
      .sm_admit_o           (sm_admit),
      .sm_admit2_o          (sm_admit2),
      .refused_i            (refused_i),
      .sm_unblock_o         (sm_unblock),
      .inv_valid_o          (inv_valid),
      .inv_o                (inv),
      .inv_credit_i         (inv_credit_i),
      .ack_valid_i          (ack_valid_i),
      .ack_i                (ack_i),
      .budget_i             (budget_i),
      .window_i             (window_i),
      .low_mark_i           (low_mark_i),
      .low_budget_o         (low_budget),
      .back_inv_count_o     (back_inv_count)
  );

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge clk_i) rst_ni == started_q);

  // the register file turns a written zero into one; small values keep the counters small
  a_settings :
  assume property (@(posedge clk_i)
      budget_i != '0 && window_i != '0 && budget_i < 16'd8 && window_i < 16'd8);

  // reference job table
  logic [Jobs-1:0] alloc_q;
  logic [Jobs-1:0] evict_q;
  logic [Jobs-1:0] counted_q;
  logic [LineBits-1:0] line_q[Jobs];
  logic [NumSm-1:0] cover_q[Jobs];
  logic [NumSm-1:0] sent_q[Jobs];
  logic [NumSm-1:0] acked_q[Jobs];
  logic [Jobs-1:0] live;
  logic [ReuseDelay-2:0] recent_free_q;
  logic create;
  logic merge;
  logic [JobIndexWidth-1:0] command_index;
  logic [NumSm-1:0] command_sms;
  logic [LineBits-1:0] command_line;

  assign create        = job_valid_i && job_cmd_i.create;
  assign merge         = job_valid_i && !job_cmd_i.create;
  assign command_index = job_cmd_i.index[JobIndexWidth-1:0];
  assign command_sms   = job_cmd_i.sms[NumSm-1:0];
  assign command_line  = job_cmd_i.line[LineBits-1:0];

  always_comb begin
    for (int unsigned job = 0; job < Jobs; job++) begin
      live[job] = alloc_q[job] && (cover_q[job] & ~acked_q[job]) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q       <= '0;
      evict_q       <= '0;
      recent_free_q <= '0;
      for (int unsigned job = 0; job < Jobs; job++) begin
        cover_q[job] <= '0;
        sent_q[job]  <= '0;
        acked_q[job] <= '0;
      end
    end else begin
      recent_free_q <= {recent_free_q[ReuseDelay-3:0], job_done_valid};
      for (int unsigned job = 0; job < Jobs; job++) begin
        if (create && command_index == JobIndexWidth'(job)) begin
          alloc_q[job] <= 1'b1;
          evict_q[job] <= !job_cmd_i.store;
          counted_q[job] <= job_cmd_i.counted;
          line_q[job] <= command_line;
          cover_q[job] <= command_sms;
          sent_q[job] <= '0;
          acked_q[job] <= '0;
        end else begin
          if (job_done_valid && job_done_index == JobIdWidth'(job)) begin
            alloc_q[job] <= 1'b0;
            evict_q[job] <= 1'b0;
          end
          if (merge && command_index == JobIndexWidth'(job)) begin
            cover_q[job] <= cover_q[job] | command_sms;
          end
          for (int unsigned sm = 0; sm < NumSm; sm++) begin
            if (inv_valid[sm] && inv[sm].job == JobIdWidth'(job)) begin
              sent_q[job][sm] <= 1'b1;
            end
            if (ack_valid_i[sm] && ack_i[sm].job == JobIdWidth'(job)) begin
              acked_q[job][sm] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // T3 creates on the offered index for a line without a live job, with the set of
  // its line, an sm to invalidate and, for a store, its store hold and admission
  a_create :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !create || job_ok && job_cmd_i.index == job_index && !job_cam_hit && command_sms != '0 &&
      (job_cmd_i.store || evict_job_ok) &&
      (!job_cmd_i.store || job_cmd_i.hold && !job_cmd_i.hold_read && job_cmd_i.counted));

  // T3 names an sm in a counted command only when its flag admits it, and the second flag when
  // its counted command of the last cycle named the sm too
  logic [NumSm-1:0] named_q;
  logic [NumSm-1:0] named;

  assign named = job_valid_i && job_cmd_i.counted ? command_sms : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      named_q <= '0;
    end else begin
      named_q <= named;
    end
  end

  a_admission :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (named & ~((named_q & sm_admit2) | (~named_q & sm_admit))) == '0);

  // T3 merges into the live job that the lookup found. A merge names sharers of the line,
  // and an sm covered by the job left the sharers when the job took it and cannot return
  // while the line has invalidations outstanding, since reads are then delivered untracked.
  logic [NumSm-1:0] merge_cover;

  always_comb begin
    merge_cover = '0;
    for (int unsigned job = 0; job < Jobs; job++) begin
      if (command_index == JobIndexWidth'(job)) begin
        merge_cover = cover_q[job];
      end
    end
  end

  // Stores and atomics merge only into counted jobs, which are the live jobs of resident
  // lines, and an eviction merge that names sms is counted exactly when the job is.
  logic merge_counted;

  always_comb begin
    merge_counted = 1'b0;
    for (int unsigned job = 0; job < Jobs; job++) begin
      if (command_index == JobIndexWidth'(job)) begin
        merge_counted = counted_q[job];
      end
    end
  end

  a_merge :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !merge || job_cam_hit && job_cmd_i.index == job_cam_index && (command_sms & merge_cover) == '0 &&
      (!job_cmd_i.counted || merge_counted) && (job_cmd_i.counted || command_sms == '0 || !merge_counted));

  // sharers are sms of the build, and lines differ in two bits only, which is all
  // the comparisons need
  a_command_fields :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      (job_cmd_i.sms >> NumSm) == '0 && (job_cmd_i.line >> LineBits) == '0 &&
      job_cmd_i.set == set_hash(
      Cfg, job_cmd_i.line
  ));

  // lookup of a line, against the reference table
  logic cam_expected;
  logic cam_index_live;

  always_comb begin
    cam_expected   = 1'b0;
    cam_index_live = 1'b0;
    for (int unsigned job = 0; job < Jobs; job++) begin
      if (live[job] && line_q[job] == command_line) begin
        cam_expected = 1'b1;
      end
      if (live[job] && line_q[job] == command_line && job_cam_index == JobIdWidth'(job)) begin
        cam_index_live = 1'b1;
      end
    end
  end

  if (!Held) begin : gen_lookup
    a_lookup :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_cam_hit == cam_expected && (!job_cam_hit || cam_index_live));
  end

  // at most one live job per line
  logic line_unique;

  always_comb begin
    line_unique = 1'b1;
    for (int unsigned first = 0; first < Jobs; first++) begin
      for (int unsigned second = first + 1; second < Jobs; second++) begin
        if (live[first] && live[second] && line_q[first] == line_q[second]) begin
          line_unique = 1'b0;
        end
      end
    end
  end

  if (!Held) begin : gen_one_live_job_per_line
    a_one_live_job_per_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni) line_unique);
  end

  // indices: the offer is a free one, a free returns an allocated one, and every
  // index freed more than ReuseDelay - 1 cycles ago is offered again
  logic offer_allocated;
  logic free_allocated;
  int unsigned allocated;
  int unsigned evictions;

  always_comb begin
    offer_allocated = 1'b0;
    free_allocated  = 1'b0;
    allocated       = 0;
    evictions       = 0;
    for (int unsigned job = 0; job < Jobs; job++) begin
      if (alloc_q[job] && job_index == JobIdWidth'(job)) begin
        offer_allocated = 1'b1;
      end
      if (alloc_q[job] && job_done_index == JobIdWidth'(job)) begin
        free_allocated = 1'b1;
      end
      allocated += 32'(alloc_q[job]);
      evictions += 32'(evict_q[job]);
    end
    for (int unsigned stage = 0; stage < ReuseDelay - 1; stage++) begin
      allocated += 32'(recent_free_q[stage]);
    end
  end

  if (!Held) begin : gen_offer_free
    a_offer_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !job_ok || 32'(job_index) < Jobs && !offer_allocated);
  end

  if (!Held) begin : gen_free_allocated
    a_free_allocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !job_done_valid || free_allocated);
  end

  if (!Held) begin : gen_no_index_lost
    a_no_index_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) allocated >= Jobs || job_ok);
  end

  if (!Held) begin : gen_eviction_class
    a_eviction_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !evict_job_ok || evictions < Cfg.EvictJobs);
  end

  // each sm of a job gets one invalidation, with the job's line, and acknowledges it;
  // a job is freed only when every sm it covers has acknowledged
  logic [NumSm-1:0] inv_expected;
  logic done_complete;

  always_comb begin
    inv_expected  = '0;
    done_complete = 1'b0;
    for (int unsigned sm = 0; sm < NumSm; sm++) begin
      for (int unsigned job = 0; job < Jobs; job++) begin
        if (inv[sm].job == JobIdWidth'(job) && alloc_q[job] && cover_q[job][sm] &&
            !sent_q[job][sm] && LineAddrWidth'(line_q[job]) == inv[sm].line) begin
          inv_expected[sm] = 1'b1;
        end
      end
    end
    for (int unsigned job = 0; job < Jobs; job++) begin
      if (job_done_index == JobIdWidth'(job) && acked_q[job] == cover_q[job]) begin
        done_complete = 1'b1;
      end
    end
  end

  for (genvar sm = 0; sm < NumSm; sm++) begin : gen_sm
    logic [$clog2(Cfg.LinkCredits + 1):0] buffered_q;
    logic ack_expected;

    if (!Held) begin : gen_inv_once
      a_inv_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !inv_valid[sm] || inv_expected[sm]);
    end

    // an l1 acknowledges only an invalidation that it has received and not yet acknowledged
    always_comb begin
      ack_expected = 1'b0;
      for (int unsigned job = 0; job < Jobs; job++) begin
        if (ack_i[sm].job == JobIdWidth'(job) && sent_q[job][sm] && !acked_q[job][sm]) begin
          ack_expected = 1'b1;
        end
      end
    end

    a_ack_received :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !ack_valid_i[sm] || ack_expected);

    // an l1 returns a credit only for an invalidation that arrived in an earlier cycle
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        buffered_q <= '0;
      end else begin
        buffered_q <= buffered_q + inv_valid[sm] - inv_credit_i[sm];
      end
    end

    a_credit_used :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !inv_credit_i[sm] || buffered_q != '0);
  end

  // the class of the victim's live job, for an eviction merge at T3
  logic victim_counted_expected;

  always_comb begin
    victim_counted_expected = 1'b0;
    for (int unsigned job = 0; job < Jobs; job++) begin
      if (victim_status_index_i == JobIdWidth'(job) && live[job] && counted_q[job]) begin
        victim_counted_expected = 1'b1;
      end
    end
  end

  if (!Held) begin : gen_victim_counted
    a_victim_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) victim_counted == victim_counted_expected);
  end

  // What the send unit is given: send bits stay until sent, a job changes class only while
  // it has none, the registered command adds exactly the bits it reports, and its counted
  // sms were admitted. The proof binv_send assumes these.
  logic [Jobs-1:0] table_pending_q[NumSm];
  logic [Jobs-1:0] table_sent_q[NumSm];
  logic [Jobs-1:0] table_counted_q;
  logic [NumSm-1:0] table_queued_q;
  logic [NumSm-1:0] table_queued_evict_q;
  logic [NumSm-1:0] table_admit_q;
  logic [NumSm-1:0] table_admit2_q;
  logic [Jobs-1:0] table_kept_any;
  logic table_follows;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      table_counted_q      <= '0;
      table_queued_q       <= '0;
      table_queued_evict_q <= '0;
      table_admit_q        <= '0;
      table_admit2_q       <= '0;
      for (int unsigned sm = 0; sm < NumSm; sm++) begin
        table_pending_q[sm] <= '0;
        table_sent_q[sm]    <= '0;
      end
    end else begin
      table_counted_q      <= u_dut.counted_q;
      table_queued_q       <= u_dut.queued;
      table_queued_evict_q <= u_dut.queued_evict;
      table_admit_q        <= sm_admit;
      table_admit2_q       <= sm_admit2;
      for (int unsigned sm = 0; sm < NumSm; sm++) begin
        table_pending_q[sm] <= u_dut.pending[sm];
        table_sent_q[sm]    <= u_dut.sent[sm];
      end
    end
  end

  always_comb begin
    logic [Jobs-1:0] kept;
    logic [Jobs-1:0] fresh;
    table_kept_any = '0;
    for (int unsigned sm = 0; sm < NumSm; sm++) begin
      table_kept_any = table_kept_any | (table_pending_q[sm] & ~table_sent_q[sm]);
    end
    table_follows = ((u_dut.counted_q ^ table_counted_q) & table_kept_any) == '0 &&
        (u_dut.queued & ~((table_queued_q & table_admit2_q) | (~table_queued_q & table_admit_q))) == '0 &&
        (u_dut.queued & u_dut.queued_evict) == '0;
    for (int unsigned sm = 0; sm < NumSm; sm++) begin
      kept  = table_pending_q[sm] & ~table_sent_q[sm];
      fresh = u_dut.pending[sm] & ~kept;
      if ((kept & ~u_dut.pending[sm]) != '0 || $countones(
              fresh & u_dut.counted_q
          ) != 32'(table_queued_q[sm]) || $countones(
              fresh & ~u_dut.counted_q
          ) != 32'(table_queued_evict_q[sm])) begin
        table_follows = 1'b0;
      end
    end
  end

  if (!Held) begin : gen_send_contract
    a_send_contract :
    assert property (@(posedge clk_i) disable iff (!rst_ni) table_follows);
  end

  if (!Held) begin : gen_free_acknowledged
    a_free_acknowledged :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !job_done_valid || done_complete);
  end

  // reference held responses: the tag labels the slot
  logic [Slots-1:0] used_q;
  logic [Slots-1:0] read_q;
  logic [Slots-1:0] arrived_q;
  logic [Slots-1:0] done_q;
  logic [JobIndexWidth-1:0] slot_job_q[Slots];
  logic [SmIdWidth-1:0] watch_sm_q;
  logic [3:0] watch_slot_q;
  logic [1:0] credit_due_q;
  logic [$clog2(Cfg.IssueCredits + 1):0] issue_credits_q;
  int unsigned read_slots;
  logic hold;
  logic [SlotWidth-1:0] hold_slot;
  logic handshake;
  logic [SlotWidth-1:0] out_slot;

  assign hold      = job_valid_i && job_cmd_i.hold;
  assign hold_slot = held_index[SlotWidth-1:0];
  assign handshake = rsp_valid && rsp_ready_i;
  assign out_slot  = rsp.tag[SlotWidth-1:0];

  always_comb begin
    read_slots = 0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      read_slots += 32'(used_q[slot] && read_q[slot]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q          <= '0;
      arrived_q       <= '0;
      done_q          <= '0;
      credit_due_q    <= '0;
      issue_credits_q <= Cfg.IssueCredits;
    end else begin
      credit_due_q <= credit_due_q + (handshake && !read_q[out_slot]) - credit_return;
      issue_credits_q <= issue_credits_q - (hold && !job_cmd_i.hold_read) + credit_return;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (hold && hold_slot == SlotWidth'(slot)) begin
          used_q[slot]     <= 1'b1;
          read_q[slot]     <= job_cmd_i.hold_read;
          arrived_q[slot]  <= 1'b0;
          done_q[slot]     <= 1'b0;
          slot_job_q[slot] <= command_index;
        end else begin
          if (handshake && out_slot == SlotWidth'(slot)) begin
            used_q[slot] <= 1'b0;
          end
          if (held_valid_i && held_index_i == MaxHeldIdWidth'(slot)) begin
            arrived_q[slot] <= 1'b1;
            if (watch_slot_i == 4'(slot)) begin
              watch_sm_q <= held_sm_i;
            end
          end
          if (job_done_valid && job_done_index == JobIdWidth'(slot_job_q[slot])) begin
            done_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // a store hold spends an issue credit and a read hold needs a free read slot,
  // both checked at T3 before the command
  if (Held) begin : gen_hold
    a_hold :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
      !hold || job_cmd_i.held == held_index &&
      (job_cmd_i.hold_read ? read_slots < Cfg.ReadHolds : issue_credits_q != '0));
  end

  // the data banks answer each held slot once, in a later cycle, a store slot with
  // no read data, and tag the response with its slot for the checks below
  logic arrival_expected;

  always_comb begin
    arrival_expected = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (held_index_i == MaxHeldIdWidth'(slot) && used_q[slot] && !arrived_q[slot] &&
          (read_q[slot] || held_rsp_i.kind != RspReadData)) begin
        arrival_expected = 1'b1;
      end
    end
  end

  if (Held) begin : gen_arrival
    a_arrival :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
      !held_valid_i || arrival_expected && held_rsp_i.tag == ReqTagWidth'(held_index_i) &&
      32'(held_sm_i) < NumSm);
  end

  // a hold takes a free slot
  logic hold_slot_used;

  always_comb begin
    hold_slot_used = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (used_q[slot] && hold_slot == SlotWidth'(slot)) begin
        hold_slot_used = 1'b1;
      end
    end
  end

  if (Held) begin : gen_hold_free_slot
    a_hold_free_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold || 32'(held_index) < Slots && !hold_slot_used);
  end

  // the solver picks one slot whose sm is kept, which is enough to catch a response sent
  // to the wrong sm and keeps one sm register in the proof
  always_ff @(posedge clk_i) begin
    watch_slot_q <= watch_slot_i;
  end

  a_watch_fixed :
  assume property (@(posedge clk_i) !rst_ni || watch_slot_i == watch_slot_q);

  // a response leaves once, after it arrived and its job was freed, and the response of
  // the watched slot goes to its own sm
  logic release_expected;

  always_comb begin
    release_expected = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (out_slot == SlotWidth'(slot) && used_q[slot] && arrived_q[slot] && done_q[slot] &&
          (watch_slot_i != 4'(slot) || rsp_sm == watch_sm_q)) begin
        release_expected = 1'b1;
      end
    end
  end

  if (Held) begin : gen_release_once
    a_release_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rsp_valid || release_expected && (rsp.tag >> SlotWidth) == '0);
  end

  // the issue credit of a store slot comes back in the cycle after its response leaves
  if (Held) begin : gen_credit_return
    a_credit_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_due_q <= 2'd1 && credit_return == (credit_due_q == 2'd1));
  end

  // Strengthening invariants for an unbounded proof. The unit's slot state follows the
  // reference, the slot words keep the tag of their slot, and a slot is picked exactly
  // while it sits in the release pipeline.
  if (Held) begin : gen_held_invariants
    typedef struct packed {
      logic [SmIdWidth-1:0]       sm;
      rsp_kind_e                  kind;
      status_e                    status;
      logic [ReqTagWidth-1:0]     tag;
      logic                       tracked;
      logic                       hint;
      logic [AmoOperandWidth-1:0] lower_data;
    } held_word_t;

    held_word_t slot_word[Slots];
    held_word_t out_word;
    logic slots_follow;
    logic [Slots-1:0] in_pipeline;
    int unsigned store_slots;

    assign out_word = held_word_t'(u_dut.u_held.u_slot_words.gen_array.rdata_q);

    always_comb begin
      slots_follow = u_dut.u_held.used_q == used_q;
      in_pipeline  = '0;
      store_slots  = 0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_word[slot] = held_word_t'(u_dut.u_held.u_slot_words.gen_array.memory[slot]);
        store_slots += 32'(used_q[slot] && !read_q[slot]);
        if (used_q[slot]) begin
          if (u_dut.u_held.read_q[slot] != read_q[slot] || u_dut.u_held.arrived_q[slot] != arrived_q[slot] ||
              u_dut.u_held.job_q[slot] != slot_job_q[slot] || u_dut.u_held.gone_q[slot] && !done_q[slot] ||
              read_q[slot] && u_dut.u_held.gone_q[slot] != done_q[slot]) begin
            slots_follow = 1'b0;
          end
          if (arrived_q[slot] && (slot_word[slot].tag != ReqTagWidth'(slot) ||
              watch_slot_i == 4'(slot) && slot_word[slot].sm != watch_sm_q)) begin
            slots_follow = 1'b0;
          end
        end
        if (u_dut.u_held.pick_valid_q && u_dut.u_held.pick_slot_q == SlotWidth'(slot) ||
            u_dut.u_held.out_valid_q && u_dut.u_held.out_slot_q == SlotWidth'(slot)) begin
          in_pipeline[slot] = 1'b1;
        end
      end
    end

    a_slots_follow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slots_follow);

    a_picked_in_pipeline :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_held.picked_q == in_pipeline &&
      (u_dut.u_held.picked_q & ~(used_q & arrived_q & u_dut.u_held.gone_q)) == '0 &&
      !(u_dut.u_held.pick_valid_q && u_dut.u_held.out_valid_q &&
        u_dut.u_held.pick_slot_q == u_dut.u_held.out_slot_q));

    a_pipeline_slots :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_dut.u_held.pick_valid_q || u_dut.u_held.pick_read_q == read_q[u_dut.u_held.pick_slot_q]) &&
      (!u_dut.u_held.out_valid_q || u_dut.u_held.out_read_q == read_q[u_dut.u_held.out_slot_q] &&
       out_word.tag == ReqTagWidth'(u_dut.u_held.out_slot_q) &&
       (watch_slot_i != 4'(u_dut.u_held.out_slot_q) || out_word.sm == watch_sm_q)));

    a_credits_follow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_due_q == 2'(u_dut.u_held.credit_return_q) &&
      32'(issue_credits_q) + store_slots + 32'(credit_due_q) == Cfg.IssueCredits);
  end

endmodule
