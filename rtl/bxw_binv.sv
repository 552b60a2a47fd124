module bxw_binv
  import bxw_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter type rsp_t = bxw_pkg::rsp_t,
    parameter type inv_t = bxw_pkg::inv_t,
    parameter type ack_t = bxw_pkg::ack_t,
    localparam int unsigned BudgetWidth = 16,
    localparam int unsigned TagWidth = line_tag_width(Cfg)
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // line lookup at t2
    input  logic [LineAddrWidth-1:0] job_cam_line_i,
    output logic                     job_cam_hit_o,
    output logic [   JobIdWidth-1:0] job_cam_index_o,
    input  logic [MaxSetIdWidth-1:0] victim_cam_set_i,
    input  logic [     TagWidth-1:0] victim_cam_tag_i,
    output logic                     victim_cam_hit_o,
    output logic [   JobIdWidth-1:0] victim_cam_index_o,

    // job state at t3
    input  logic        [JobIdWidth-1:0] job_status_index_i,
    output job_status_t                  job_status_o,
    input  logic        [JobIdWidth-1:0] victim_status_index_i,
    output job_status_t                  victim_status_o,
    output logic                         victim_counted_o,

    // free entries offered to t3
    output logic                      job_ok_o,
    output logic [    JobIdWidth-1:0] job_index_o,
    output logic                      evict_job_ok_o,
    output logic [MaxHeldIdWidth-1:0] held_index_o,
    output logic                      read_hold_ok_o,
    output logic                      target_hold_ok_o,

    // command from t3
    input logic     job_valid_i,
    input job_cmd_t job_cmd_i,

    // job completion
    output logic                  job_done_valid_o,
    output logic [JobIdWidth-1:0] job_done_index_o,
    output logic                  jobdone_valid_o,
    output op_t                   jobdone_op_o,
    input  logic                  jobdone_ready_i,

    // held responses
    input  logic                      held_valid_i,
    input  logic [MaxHeldIdWidth-1:0] held_index_i,
    input  logic [     SmIdWidth-1:0] held_sm_i,
    input  rsp_t                      held_rsp_i,
    output logic                      rsp_valid_o,
    output logic [     SmIdWidth-1:0] rsp_sm_o,
    output rsp_t                      rsp_o,
    input  logic                      rsp_ready_i,
    output logic                      credit_return_o,
    output logic                      unblock_o,

    // sms that can take one, or two, more invalidations of stores
    output logic [Cfg.NumSm-1:0] sm_admit_o,
    output logic [Cfg.NumSm-1:0] sm_admit2_o,
    input  logic [Cfg.NumSm-1:0] refused_i,
    output logic                 sm_unblock_o,

    // sm links
    output logic inv_valid_o [Cfg.NumSm],
    output inv_t inv_o       [Cfg.NumSm],
    input  logic inv_credit_i[Cfg.NumSm],
    input  logic ack_valid_i [Cfg.NumSm],
    input  ack_t ack_i       [Cfg.NumSm],

    // budget
    input  logic [BudgetWidth-1:0] budget_i,
    input  logic [BudgetWidth-1:0] window_i,
    input  logic [BudgetWidth-1:0] low_mark_i,
    output logic                   low_budget_o,
    output logic [    SmIdWidth:0] back_inv_count_o
);

  localparam int unsigned Jobs = Cfg.Jobs;
  localparam int unsigned NumSm = Cfg.NumSm;
  localparam int unsigned JobIndexWidth = $clog2(Cfg.Jobs);
  localparam int unsigned JobCountWidth = $clog2(Cfg.Jobs + 1);
  localparam int unsigned EvictCountWidth = $clog2(Cfg.EvictJobs + 1);
  localparam int unsigned SlotWidth = $clog2(Cfg.HeldResps);
  localparam int unsigned Quarantine = 4;
  localparam int unsigned LowJobs = 4;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [MaxSetIdWidth-1:0] set;
  } jobdone_t;

  // every store job keeps one issue credit until its index is free again, so
  // the table needs a job for every credit and every eviction
  if (Jobs > (1 << JobIdWidth) || Jobs < Cfg.IssueCredits + Cfg.EvictJobs || NumSm > MaxSm ||
      Cfg.HeldResps > (1 << MaxHeldIdWidth)) begin : gen_parameter_check
    $error("bxw_binv: job table, held slots or sm count do not fit the configuration");
  end

  function automatic logic [JobIndexWidth-1:0] first_job(logic [Jobs-1:0] jobs);
    logic [JobIndexWidth-1:0] index;
    index = '0;
    for (int i = Jobs - 1; i >= 0; i--) begin
      if (jobs[i]) begin
        index = JobIndexWidth'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [JobIndexWidth-1:0] encode_job(logic [Jobs-1:0] onehot);
    logic [JobIndexWidth-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < Jobs; i++) begin
      index = index | ({JobIndexWidth{onehot[i]}} & JobIndexWidth'(i));
    end
    return index;
  endfunction

  // job table
  logic     [           Jobs-1:0] valid_q;
  logic     [           Jobs-1:0] store_q;
  logic     [           Jobs-1:0] counted_q;
  logic     [  LineAddrWidth-1:0] line_q                [      Jobs];
  logic     [  MaxSetIdWidth-1:0] set_q                 [      Jobs];
  logic     [          NumSm-1:0] send_q                [      Jobs];
  logic     [          NumSm-1:0] ack_q                 [      Jobs];
  logic     [           Jobs-1:0] merge_live;
  logic     [           Jobs-1:0] live;
  logic     [           Jobs-1:0] dead;

  // free list and classes
  logic     [           Jobs-1:0] avail_q;
  logic     [  JobCountWidth-1:0] avail_count_q;
  logic                           job_ok_q;
  logic     [  JobIndexWidth-1:0] job_index_q;
  logic                           job_second_ok_q;
  logic     [  JobIndexWidth-1:0] job_second_index_q;
  logic     [EvictCountWidth-1:0] evict_count_q;
  logic                           evict_ok_q;
  logic                           evict_second_ok_q;
  logic     [     Quarantine-1:0] quarantine_valid_q;
  logic     [     Quarantine-1:0] quarantine_store_q;
  logic     [  JobIndexWidth-1:0] quarantine_index_q    [Quarantine];
  logic                           evict_retired_q;
  logic                           low_budget_q;

  // command register and the events of this cycle
  logic                           command_valid_q;
  logic                           command_create_q;
  logic                           command_store_q;
  logic                           command_counted_q;
  logic     [  JobIndexWidth-1:0] command_index_q;
  logic     [  LineAddrWidth-1:0] command_line_q;
  logic     [  MaxSetIdWidth-1:0] command_set_q;
  logic     [          NumSm-1:0] command_sms_q;
  logic     [          NumSm-1:0] command_acked_q;
  logic                           create;
  logic                           merge;
  logic     [  JobIndexWidth-1:0] command_index;
  logic     [          NumSm-1:0] command_sms;
  logic     [          NumSm-1:0] command_cover_q;
  logic                           command_job_counted_q;
  logic     [          NumSm-1:0] command_added;
  logic                           command_counted;
  logic     [          NumSm-1:0] arriving_cover;
  logic                           arriving_counted;
  logic                           created_match;
  logic                           created_victim_match;
  logic     [          NumSm-1:0] ack_clear             [      Jobs];
  logic     [          NumSm-1:0] send_clear            [      Jobs];
  logic     [           Jobs-1:0] pending               [     NumSm];
  logic     [           Jobs-1:0] sent                  [     NumSm];
  logic     [           Jobs-1:0] free_candidates;
  logic     [           Jobs-1:0] free_grant;
  logic     [  JobIndexWidth-1:0] free_index;
  logic                           free_valid;
  logic                           free_store;
  logic                           retire;
  logic     [  JobIndexWidth-1:0] retire_index;
  logic                           retire_evict;
  logic     [           Jobs-1:0] retire_onehot;
  logic     [           Jobs-1:0] avail_next;
  logic     [           Jobs-1:0] avail_offered;
  logic                           offer_ok;
  logic     [  JobIndexWidth-1:0] offer_index;
  logic     [EvictCountWidth-1:0] evict_next;
  logic                           evict_offer_ok;
  logic                           token_low;
  logic                           read_released;
  logic     [          NumSm-1:0] queued;
  logic     [          NumSm-1:0] queued_evict;
  logic     [          NumSm-1:0] admitted;
  logic     [      SlotWidth-1:0] held_slot_offer;
  logic                           held_slot_ok;

  // job-done queue
  logic                           jobdone_push;
  logic                           jobdone_full;
  logic                           jobdone_empty;
  // the queue is sized to the job table and gated by its full flag alone
  // verilator lint_off UNUSEDSIGNAL
  logic                           jobdone_almost_full;
  logic     [  JobCountWidth-1:0] jobdone_count;
  // verilator lint_on UNUSEDSIGNAL
  jobdone_t                       jobdone_in;
  jobdone_t                       jobdone_head;

  // The command from T3 is registered and applied one cycle later. The
  // lookups and the offers below count the registered command as applied, so
  // T2 and T3 see the table as if it had been written at the T3 edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_valid_q <= 1'b0;
    end else begin
      command_valid_q <= job_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    command_create_q <= job_cmd_i.create;
    command_store_q  <= job_cmd_i.store;
    command_counted_q <= job_cmd_i.counted;
    command_cover_q <= arriving_cover;
    command_job_counted_q <= arriving_counted;
    command_index_q  <= job_cmd_i.index[JobIndexWidth-1:0];
    command_line_q   <= job_cmd_i.line;
    command_set_q    <= job_cmd_i.set;
    command_sms_q    <= job_cmd_i.sms[NumSm-1:0];
    // sms that acknowledge the merged job in the command cycle are not added again
    for (int unsigned sm = 0; sm < NumSm; sm++) begin
      command_acked_q[sm] <= ack_valid_i[sm] && ack_i[sm].job == job_cmd_i.index;
    end
  end

  assign create        = command_valid_q && command_create_q;
  assign merge         = command_valid_q && !command_create_q;
  assign command_index = command_index_q;
  assign command_sms   = command_sms_q & ~command_acked_q;

  // live jobs, with a registered merge that adds sms to a job whose vectors just emptied
  always_comb begin
    for (int unsigned job = 0; job < Jobs; job++) begin
      merge_live[job] = merge && command_sms != '0 && command_index == JobIndexWidth'(job);
      live[job] = valid_q[job] && ((send_q[job] | ack_q[job]) != '0 || merge_live[job]);
      dead[job] = valid_q[job] && !live[job];
    end
  end

  // lookup by line, and by set and tag for the victim, whose tag arrives late
  assign created_match = create && command_line_q == job_cam_line_i;
  assign created_victim_match = create && command_set_q == victim_cam_set_i && TagWidth'(line_tag(
      Cfg, command_line_q
  )) == victim_cam_tag_i;

  always_comb begin
    logic [Jobs-1:0] job_match;
    logic [Jobs-1:0] victim_set_match;
    logic [Jobs-1:0] victim_match;
    for (int unsigned job = 0; job < Jobs; job++) begin
      job_match[job] = (live[job] && line_q[job] == job_cam_line_i) ||
          (created_match && command_index == JobIndexWidth'(job));
      victim_set_match[job] = live[job] && set_q[job] == victim_cam_set_i;
      victim_match[job] = (victim_set_match[job] &&
                           TagWidth'(line_tag(Cfg, line_q[job])) == victim_cam_tag_i) ||
          (created_victim_match && command_index == JobIndexWidth'(job));
    end
    job_cam_hit_o      = job_match != '0;
    job_cam_index_o    = JobIdWidth'(encode_job(job_match));
    victim_cam_hit_o   = victim_match != '0;
    victim_cam_index_o = JobIdWidth'(encode_job(victim_match));
  end

  // state of one job. A job created by the registered command is live but its
  // line is not written yet, so T3 takes the line from the operation in T4.
  always_comb begin
    logic [JobIndexWidth-1:0] job_index;
    logic [JobIndexWidth-1:0] victim_index;
    logic                     job_created;
    logic                     victim_created;
    job_index = job_status_index_i[JobIndexWidth-1:0];
    victim_index = victim_status_index_i[JobIndexWidth-1:0];
    job_created = create && job_status_index_i == JobIdWidth'(command_index);
    victim_created = create && victim_status_index_i == JobIdWidth'(command_index);
    job_status_o.live = 32'(job_status_index_i) < Jobs && (live[job_index] || job_created);
    job_status_o.line = line_q[job_index];
    victim_status_o.live = 32'(victim_status_index_i) < Jobs &&
        (live[victim_index] || victim_created);
    victim_status_o.line = line_q[victim_index];
    victim_counted_o = victim_status_o.live &&
        (victim_created ? command_counted_q : counted_q[victim_index]);
  end

  // The sms that the registered command adds, and whether they count against the tokens of
  // their sms. A job is counted from a create or merge by an admitted command on. The cover
  // and class of its job are looked up when the command arrives, with the command then
  // registered taken as applied, to keep the lookup out of the send path.
  always_comb begin
    arriving_cover   = '0;
    arriving_counted = 1'b0;
    for (int unsigned job = 0; job < Jobs; job++) begin
      if (job_cmd_i.index == JobIdWidth'(job)) begin
        arriving_cover   = send_q[job] | ack_q[job];
        arriving_counted = counted_q[job];
      end
    end
    if (command_valid_q && job_cmd_i.index == JobIdWidth'(command_index)) begin
      arriving_cover = arriving_cover | command_sms;
      if (command_create_q) begin
        arriving_counted = command_counted_q;
      end
    end
  end

  assign command_added   = command_valid_q ? command_sms & ~command_cover_q : '0;
  assign command_counted = command_counted_q || (!command_create_q && command_job_counted_q);
  assign queued          = command_counted ? command_added : '0;
  assign queued_evict    = command_counted ? '0 : command_added;
  assign admitted        = job_valid_i && job_cmd_i.counted ? job_cmd_i.sms[NumSm-1:0] : '0;

  // acknowledges and sends by job
  always_comb begin
    for (int unsigned job = 0; job < Jobs; job++) begin
      for (int unsigned sm = 0; sm < NumSm; sm++) begin
        ack_clear[job][sm] = ack_valid_i[sm] && ack_i[sm].job == JobIdWidth'(job);
      end
    end
  end

  always_comb begin
    for (int unsigned job = 0; job < Jobs; job++) begin
      for (int unsigned sm = 0; sm < NumSm; sm++) begin
        pending[sm][job] = send_q[job][sm];
      end
    end
  end

  always_comb begin
    for (int unsigned job = 0; job < Jobs; job++) begin
      for (int unsigned sm = 0; sm < NumSm; sm++) begin
        send_clear[job][sm] = sent[sm][job];
      end
    end
  end

  // one dead job is freed per cycle, and a store job only while its
  // job-done operation has room
  assign free_candidates = dead & (jobdone_full ? ~store_q : '1);

  bxw_rr_arb #(
      .Requesters(Jobs)
  ) u_free (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (free_candidates),
      .grant_o      (free_grant),
      .grant_index_o(free_index),
      .advance_i    (1'b1)
  );

  assign free_valid = free_candidates != '0;
  assign free_store = store_q[free_index];

  // job table update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      store_q   <= '0;
      counted_q <= '0;
      for (int unsigned job = 0; job < Jobs; job++) begin
        send_q[job] <= '0;
        ack_q[job]  <= '0;
      end
    end else begin
      for (int unsigned job = 0; job < Jobs; job++) begin
        if (create && command_index == JobIndexWidth'(job)) begin
          valid_q[job]   <= 1'b1;
          store_q[job]   <= command_store_q;
          counted_q[job] <= command_counted_q;
          send_q[job]    <= command_sms;
          ack_q[job]     <= '0;
        end else begin
          if (free_grant[job]) begin
            valid_q[job] <= 1'b0;
          end
          // a merge adds only sms in neither vector, so no sm gets two
          // invalidations of one job
          if (merge && command_index == JobIndexWidth'(job)) begin
            counted_q[job] <= counted_q[job] || command_counted_q;
            send_q[job] <= (send_q[job] & ~send_clear[job]) | (command_sms & ~send_q[job] & ~ack_q[job]);
          end else begin
            send_q[job] <= send_q[job] & ~send_clear[job];
          end
          ack_q[job] <= (ack_q[job] | send_clear[job]) & ~ack_clear[job];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (create) begin
      line_q[command_index] <= command_line_q;
      set_q[command_index]  <= command_set_q;
    end
  end

  // freed indices wait out every operation that could have looked them up
  assign retire       = quarantine_valid_q[Quarantine-1];
  assign retire_index = quarantine_index_q[Quarantine-1];
  assign retire_evict = retire && !quarantine_store_q[Quarantine-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarantine_valid_q <= '0;
      quarantine_store_q <= '0;
    end else begin
      quarantine_valid_q <= {quarantine_valid_q[Quarantine-2:0], free_valid};
      quarantine_store_q <= {quarantine_store_q[Quarantine-2:0], free_store};
    end
  end

  always_ff @(posedge clk_i) begin
    quarantine_index_q[0] <= free_index;
    for (int unsigned stage = 1; stage < Quarantine; stage++) begin
      quarantine_index_q[stage] <= quarantine_index_q[stage-1];
    end
  end

  // free list, offered lowest index first
  always_comb begin
    for (int unsigned job = 0; job < Jobs; job++) begin
      retire_onehot[job] = retire && retire_index == JobIndexWidth'(job);
    end
  end

  // The index taken by the registered create is still in avail_q, so each
  // offer keeps a second choice for the cycle after a create.
  assign offer_ok = create ? job_second_ok_q : job_ok_q;
  assign offer_index = create ? job_second_index_q : job_index_q;
  assign evict_offer_ok = (create && !command_store_q) ? evict_second_ok_q : evict_ok_q;

  assign avail_next = (avail_q | retire_onehot) & ~(create ? Jobs'(1) << command_index : Jobs'(0));
  assign avail_offered = avail_next & ~(Jobs'(1) << offer_index);
  assign evict_next = evict_count_q - EvictCountWidth'(retire_evict) +
      EvictCountWidth'(create && !command_store_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q            <= '1;
      avail_count_q      <= JobCountWidth'(Jobs);
      job_ok_q           <= 1'b1;
      job_index_q        <= '0;
      job_second_ok_q    <= 1'b1;
      job_second_index_q <= JobIndexWidth'(1);
      evict_count_q      <= '0;
      evict_ok_q         <= 1'b1;
      evict_second_ok_q  <= Cfg.EvictJobs > 1;
      evict_retired_q    <= 1'b0;
      low_budget_q       <= 1'b0;
    end else begin
      avail_q <= avail_next;
      avail_count_q <= avail_count_q + JobCountWidth'(retire) - JobCountWidth'(create);
      job_ok_q <= avail_next != '0;
      job_index_q <= first_job(avail_next);
      job_second_ok_q <= avail_offered != '0;
      job_second_index_q <= first_job(avail_offered);
      evict_count_q <= evict_next;
      evict_ok_q <= 32'(evict_next) < Cfg.EvictJobs;
      evict_second_ok_q <= 32'(evict_next) + 1 < Cfg.EvictJobs;
      evict_retired_q <= retire_evict;
      // with the eviction class full, a miss whose victim has sharers is
      // replayed until an eviction job frees
      low_budget_q <= token_low || avail_count_q - JobCountWidth'(create) < JobCountWidth'(LowJobs) ||
          !evict_offer_ok;
    end
  end

  // job-done operations of store jobs
  assign jobdone_push = free_valid && free_store;
  assign jobdone_in   = '{line: line_q[free_index], set: set_q[free_index]};

  bxw_fifo #(
      .T         (jobdone_t),
      .Depth     (Jobs),
      .AlmostFull(Jobs)
  ) u_jobdone (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (jobdone_push),
      .data_i       (jobdone_in),
      .full_o       (jobdone_full),
      .pop_i        (jobdone_valid_o && jobdone_ready_i),
      .data_o       (jobdone_head),
      .empty_o      (jobdone_empty),
      .count_o      (jobdone_count),
      .almost_full_o(jobdone_almost_full)
  );

  always_comb begin
    jobdone_op_o         = '0;
    jobdone_op_o.src     = SrcMshr;
    jobdone_op_o.op_type = OpJobDone;
    jobdone_op_o.line    = jobdone_head.line;
    jobdone_op_o.set     = jobdone_head.set;
  end

  assign jobdone_valid_o = !jobdone_empty;

  // held responses
  bxw_binv_held #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_held (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_valid_i    (job_valid_i && job_cmd_i.hold),
      .hold_slot_i     (job_cmd_i.held[SlotWidth-1:0]),
      .hold_read_i     (job_cmd_i.hold_read),
      .hold_job_i      (job_cmd_i.index[JobIndexWidth-1:0]),
      .freed_valid_i   (free_valid),
      .freed_index_i   (free_index),
      .retired_valid_i (retire),
      .retired_index_i (retire_index),
      .held_valid_i    (held_valid_i),
      .held_slot_i     (held_index_i[SlotWidth-1:0]),
      .held_sm_i       (held_sm_i),
      .held_rsp_i      (held_rsp_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_sm_o        (rsp_sm_o),
      .rsp_o           (rsp_o),
      .rsp_ready_i     (rsp_ready_i),
      .slot_index_o    (held_slot_offer),
      .slot_ok_o       (held_slot_ok),
      .read_hold_ok_o  (read_hold_ok_o),
      .target_hold_ok_o(target_hold_ok_o),
      .credit_return_o (credit_return_o),
      .read_released_o (read_released)
  );

  // invalidations
  bxw_binv_send #(
      .Cfg  (Cfg),
      .inv_t(inv_t)
  ) u_send (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pending_i     (pending),
      .counted_i     (counted_q),
      .queued_i      (queued),
      .queued_evict_i(queued_evict),
      .job_line_i    (line_q),
      .sent_o        (sent),
      .admit_o       (sm_admit_o),
      .admit2_o      (sm_admit2_o),
      .admitted_i    (admitted),
      .refused_i     (refused_i),
      .unblock_o     (sm_unblock_o),
      .inv_valid_o   (inv_valid_o),
      .inv_o         (inv_o),
      .inv_credit_i  (inv_credit_i),
      .budget_i      (budget_i),
      .window_i      (window_i),
      .low_mark_i    (low_mark_i),
      .token_low_o   (token_low),
      .sent_count_o  (back_inv_count_o)
  );

  // outputs
  assign job_ok_o         = offer_ok;
  assign job_index_o      = JobIdWidth'(offer_index);
  assign evict_job_ok_o   = evict_offer_ok;
  assign held_index_o     = MaxHeldIdWidth'(held_slot_offer);
  assign job_done_valid_o = free_valid;
  assign job_done_index_o = JobIdWidth'(free_index);
  assign unblock_o        = read_released || evict_retired_q;
  assign low_budget_o     = low_budget_q;

`ifndef SYNTHESIS
  localparam logic [MaxSm-1:0] SmMask = MaxSm'((64'd1 << NumSm) - 1);

  logic line_unique;
  logic command_line_live;
  logic [Jobs-1:0] occupied;
  int unsigned quarantined_evictions;

  // the command at the port, checked against the table as T3 saw it
  logic arriving_create;
  logic arriving_merge;
  logic [JobIndexWidth-1:0] arriving_index;
  logic arriving_target_live;

  assign arriving_create = job_valid_i && job_cmd_i.create;
  assign arriving_merge = job_valid_i && !job_cmd_i.create;
  assign arriving_index = job_cmd_i.index[JobIndexWidth-1:0];
  assign arriving_target_live = (live[arriving_index] && line_q[arriving_index] == job_cmd_i.line) ||
      (create && command_index == arriving_index && command_line_q == job_cmd_i.line);

  always_comb begin
    for (int unsigned job = 0; job < Jobs; job++) begin
      occupied[job] = (send_q[job] | ack_q[job]) != '0;
    end
  end

  always_comb begin
    line_unique = 1'b1;
    command_line_live = 1'b0;
    quarantined_evictions = 0;
    for (int unsigned first = 0; first < Jobs; first++) begin
      for (int unsigned second = first + 1; second < Jobs; second++) begin
        if (live[first] && live[second] && line_q[first] == line_q[second]) begin
          line_unique = 1'b0;
        end
      end
      if (live[first] && line_q[first] == job_cmd_i.line) begin
        command_line_live = 1'b1;
      end
    end
    if (create && command_line_q == job_cmd_i.line) begin
      command_line_live = 1'b1;
    end
    for (int unsigned stage = 0; stage < Quarantine; stage++) begin
      if (quarantine_valid_q[stage] && !quarantine_store_q[stage]) begin
        quarantined_evictions++;
      end
    end
  end

  a_one_live_job_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_unique)
  else $error("bxw_binv: two live jobs hold one line");

  a_create_free_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arriving_create |-> offer_ok && job_cmd_i.index == job_index_o && avail_q[arriving_index] &&
      !valid_q[arriving_index] && !(create && command_index == arriving_index))
  else $error("bxw_binv: create did not take the offered free index");

  a_create_new_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arriving_create |-> !command_line_live)
  else $error("bxw_binv: create for a line that has a live job");

  // the victim lookup takes set and tag for the line
  a_create_set_of_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arriving_create |-> job_cmd_i.set == set_hash(
      Cfg, job_cmd_i.line
  ))
  else $error("bxw_binv: job created with a set that is not the hash of its line");

  a_create_has_sms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arriving_create |-> job_cmd_i.sms[NumSm-1:0] != '0)
  else $error("bxw_binv: create without an sm to invalidate");

  a_create_eviction_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arriving_create && !job_cmd_i.store |-> evict_offer_ok)
  else $error("bxw_binv: eviction job created while none was offered");

  a_store_job_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arriving_create && job_cmd_i.store |-> job_cmd_i.hold && !job_cmd_i.hold_read)
  else $error("bxw_binv: store job created without its store hold");

  a_store_create_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arriving_create && job_cmd_i.store |-> job_cmd_i.counted)
  else $error("bxw_binv: store job created without admission");

  // T3 admits an sm named by its counted command of the previous cycle against the second flag
  logic [NumSm-1:0] admitted_last_q;
  logic [NumSm-1:0] admit_used;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_last_q <= '0;
    end else begin
      admitted_last_q <= admitted;
    end
  end

  assign admit_used = (admitted_last_q & sm_admit2_o) | (~admitted_last_q & sm_admit_o);

  a_counted_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (admitted & ~admit_used) == '0)
  else
    $error(
        "bxw_binv: counted command names sms %0h that were not admitted",
        $sampled(
            admitted & ~admit_used
        )
    );

  // A live job keeps its class. Stores and atomics merge only into counted jobs, and an
  // eviction merge that adds sms is counted exactly when the job is.
  a_merge_keeps_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arriving_merge && (job_cmd_i.counted || job_cmd_i.sms[NumSm-1:0] != '0) |->
      job_cmd_i.counted == arriving_counted)
  else $error("bxw_binv: merge into job %0d changes its class", $sampled(job_cmd_i.index));

  a_merge_live_same_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arriving_merge |-> 32'(job_cmd_i.index) < Jobs && arriving_target_live)
  else
    $error(
        "bxw_binv: merge into job %0d, which is not live on that line", $sampled(job_cmd_i.index)
    );

  a_command_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i |-> (job_cmd_i.sms & ~SmMask) == '0 && (!job_cmd_i.hold_read || job_cmd_i.hold) &&
      (!job_cmd_i.hold || (held_slot_ok && job_cmd_i.held == held_index_o)))
  else $error("bxw_binv: job command fields out of range or hold not on the offered slot");

  a_eviction_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(evict_count_q) <= Cfg.EvictJobs &&
      32'(evict_count_q) == $countones(
      valid_q & ~store_q
  ) + quarantined_evictions)
  else $error("bxw_binv: eviction job count %0d is wrong", $sampled(evict_count_q));

  a_index_accounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q & avail_q) == '0 && 32'(avail_count_q) == $countones(
      avail_q
  ) && $countones(
      valid_q
  ) + $countones(
      avail_q
  ) + $countones(
      quarantine_valid_q
  ) == Jobs)
  else $error("bxw_binv: job indices lost or duplicated");

  a_free_job_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (occupied & ~valid_q) == '0)
  else $error("bxw_binv: a free index holds send or acknowledge bits");

  a_held_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_valid_i |-> 32'(held_index_i) < Cfg.HeldResps)
  else $error("bxw_binv: held response for slot %0d beyond the pool", $sampled(held_index_i));

  a_free_only_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_done_valid_o |-> valid_q[free_index] && !live[free_index])
  else $error("bxw_binv: job %0d freed while live", $sampled(free_index));

  a_jobdone_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobdone_push |-> !jobdone_full)
  else $error("bxw_binv: job-done queue overflow");

  a_jobdone_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jobdone_valid_o && !jobdone_ready_i |=> jobdone_valid_o && $stable(
      jobdone_op_o
  ))
  else $error("bxw_binv: job-done operation changed before it was taken");

  // Sms invalidated by each job since its create. The tag pipeline never names in a merge
  // an sm that the job has invalidated, but the unit accepts one that has acknowledged and
  // invalidates it again, so such a merge clears the record.
  logic [NumSm-1:0] inv_seen_q[Jobs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned job = 0; job < Jobs; job++) begin
        inv_seen_q[job] <= '0;
      end
    end else begin
      for (int unsigned job = 0; job < Jobs; job++) begin
        for (int unsigned sm = 0; sm < NumSm; sm++) begin
          if (command_valid_q && command_index == JobIndexWidth'(job) &&
              (command_create_q || command_sms[sm] && !send_q[job][sm] && !ack_q[job][sm])) begin
            inv_seen_q[job][sm] <= 1'b0;
          end else if (inv_valid_o[sm] && inv_o[sm].job == JobIdWidth'(job)) begin
            inv_seen_q[job][sm] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar sm = 0; sm < NumSm; sm++) begin : gen_ack_check
    a_inv_once_per_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        inv_valid_o[sm] |-> 32'(inv_o[sm].job) < Jobs && valid_q[inv_o[sm].job[JobIndexWidth-1:0]] &&
        !inv_seen_q[inv_o[sm].job[JobIndexWidth-1:0]][sm])
    else
      $error("bxw_binv: sm %0d got a second invalidation of job %0d", sm, $sampled(inv_o[sm].job));

    a_ack_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ack_valid_i[sm] |-> 32'(ack_i[sm].job) < Jobs && valid_q[ack_i[sm].job[JobIndexWidth-1:0]] &&
        ack_q[ack_i[sm].job[JobIndexWidth-1:0]][sm])
    else
      $error(
          "bxw_binv: sm %0d acknowledged job %0d, which waits for no acknowledge from it",
          sm,
          $sampled(
              ack_i[sm].job
          )
      );
  end
`endif

endmodule
