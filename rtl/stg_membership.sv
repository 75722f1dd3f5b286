// Membership and clique avoidance

module stg_membership
  import stg_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_n_i,
    // Only some fields of the shared structs are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stg_cfg_t               cfg_i,
    input  stg_member_slot_t [NumNodes-1:0] member_slots_i,
    input  stg_tb_t                tb_i,
    input  stg_poc_ctrl_t          poc_i,
    input  stg_frame_evt_t         frame_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [63:0] tx_vector_o,
    output logic                   mem_flag_o,
    output logic                   minority_o,
    output logic                   majority_o,
    output stg_mem_status_t        status_o
);

  `include "stg_assert.svh"

  localparam int unsigned MaxNodes = 64;
  localparam int unsigned VoteW = 8;
  localparam int unsigned YesW = 2;
  localparam int unsigned CountW = 7;
  localparam int unsigned CloseDelay = 32;
  localparam int unsigned CloseW = $clog2(CloseDelay);
  localparam logic [YesW-1:0] YesQuorum = YesW'(2);

  logic                           running_q;
  logic                           full_q;
  logic                           full_d;
  logic                           normal_start_q;
  logic                           normal_start_d;
  logic                           flag_q;
  logic                           flag_d;
  logic                           armed_q;
  logic                           armed_d;
  logic            [  CloseW-1:0] close_timer_q;
  logic            [  CloseW-1:0] close_timer_d;
  logic            [MaxNodes-1:0] rx_q;
  logic            [MaxNodes-1:0] rx_d;
  logic            [MaxNodes-1:0] voted_q;
  logic            [MaxNodes-1:0] voted_d;
  logic            [MaxNodes-1:0] last_voted_q;
  logic            [MaxNodes-1:0] last_voted_d;
  logic            [MaxNodes-1:0] established_q;
  logic            [MaxNodes-1:0] established_d;
  logic signed     [   VoteW-1:0] balance_q      [  MaxNodes];
  logic signed     [   VoteW-1:0] balance_d      [  MaxNodes];
  logic            [    YesW-1:0] yes_q          [  MaxNodes];
  logic            [    YesW-1:0] yes_d          [  MaxNodes];
  logic            [  CountW-1:0] heard_q;
  logic            [  CountW-1:0] heard_d;
  logic            [MaxNodes-1:0] accepted_q;
  logic            [MaxNodes-1:0] accepted_d;
  logic            [  CountW-1:0] heard_settled_q;
  logic            [  CountW-1:0] heard_settled_d;
  logic            [  CountW-1:0] heard_reference_q;
  logic            [  CountW-1:0] heard_reference_d;
  logic            [MaxNodes-1:0] members_q;
  logic            [MaxNodes-1:0] members_d;
  logic            [MaxNodes-1:0] tx_vector_q;
  logic            [MaxNodes-1:0] tx_vector_d;
  logic            [         3:0] settled_bytes_q [MaxNodes/8];
  logic            [         3:0] reference_bytes_q [MaxNodes/8];
  logic            [  CountW-1:0] settled_count_q;
  logic            [  CountW-1:0] reference_count_q;
  logic                           minority_q;
  logic                           minority_d;
  logic                           majority_q;
  logic                           majority_d;
  stg_mem_status_t                status_q;
  stg_mem_status_t                status_d;

  logic                           normal_now;
  logic                           close;
  logic                           counted;
  logic                           vote;
  logic            [   NodeW-1:0] sender;
  logic            [MaxNodes-1:0] sender_bit;
  logic            [MaxNodes-1:0] self_bit;
  stg_member_slot_t               sender_slot;
  logic                           owner;
  logic            [MaxNodes-1:0] settled_reference;
  logic            [MaxNodes-1:0] reference;
  logic            [MaxNodes-1:0] other_voters;
  logic                           voters_reject;
  logic                           minority_settled;
  logic                           minority_reference;
  logic            [MaxNodes-1:0] resolved;
  logic                           tested;
  logic                           in_minority;

  assign normal_now = poc_i.state == POC_NORMAL_ACTIVE || poc_i.state == POC_NORMAL_PASSIVE;

  // Decode the frame event: valid static frames count, those with a vector also vote
  assign sender = frame_evt_i.header.node_id;
  assign sender_bit = MaxNodes'(1) << sender;
  assign self_bit = MaxNodes'(1) << cfg_i.node_id;

  // Count a checked node ID only in the slot that the table gives it, so that a faulty sender
  // cannot set the bit of another node
  assign sender_slot = member_slots_i[sender];
  assign owner = !sender_slot.checked || frame_evt_i.header.slot_id == SlotW'(sender_slot.slot);

  assign counted = tb_i.running && frame_evt_i.valid && frame_evt_i.scheduled &&
      frame_evt_i.header.slot_id != '0 &&
      frame_evt_i.header.slot_id <= SlotW'(cfg_i.static_slots) && owner;
  assign vote = counted && frame_evt_i.header.membership && !voted_q[sender];

  // Close the cycle a fixed delay after the NIT starts, once the last static frame is counted
  always_comb begin
    armed_d       = armed_q;
    close_timer_d = close_timer_q;
    close         = 1'b0;
    if (!tb_i.running) begin
      armed_d = 1'b0;
    end else if (tb_i.nit_start) begin
      armed_d       = 1'b1;
      close_timer_d = CloseW'(CloseDelay - 1);
    end else if (armed_q) begin
      if (close_timer_q == '0) begin
        close   = 1'b1;
        armed_d = 1'b0;
      end else begin
        close_timer_d = close_timer_q - CloseW'(1);
      end
    end
  end

  // Resolve M from the votes: a quorum of yes votes and more yes than no
  always_comb begin
    for (int unsigned i = 0; i < MaxNodes; i++) begin
      resolved[i] = full_q && balance_q[i] > 0 && yes_q[i] >= YesQuorum;
    end
  end

  // Accept the heard nodes of M(c - 1), V(c - 1) and the voters of cycle c, and reject the
  // unheard ones of M(c - 1), and of V(c - 1) when it holds two other nodes. The quorum can
  // leave a live node out of M, so a reference of M alone lets two halves of a split cluster
  // both stay active, while a single other voter in V(c - 1) may be the faulty node. Such a
  // voter is rejected only once it has been in M since the schedule started, which takes the
  // yes votes of two other nodes.
  assign other_voters = last_voted_q & ~self_bit;
  assign voters_reject = (other_voters & (other_voters - MaxNodes'(1))) != '0;
  assign reference = (members_q | last_voted_q) & ~self_bit;
  assign settled_reference = (members_q | (other_voters & established_q)) & ~self_bit;

  // Test the clique: accepted 1 + heard against rejected unheard
  assign tested = close && full_q && normal_now;
  assign minority_settled = (CountW + 1)'(heard_q) + (CountW + 1)'(heard_settled_q) +
      (CountW + 1)'(1) <= (CountW + 1)'(settled_count_q);
  assign minority_reference = (CountW + 1)'(heard_q) + (CountW + 1)'(heard_reference_q) +
      (CountW + 1)'(1) <= (CountW + 1)'(reference_count_q);
  assign in_minority = voters_reject ? minority_reference : minority_settled;

  // Track cycles, reception, votes and the vector to send
  always_comb begin
    full_d           = full_q;
    normal_start_d   = normal_start_q;
    flag_d           = flag_q;
    rx_d             = rx_q;
    voted_d          = voted_q;
    last_voted_d     = last_voted_q;
    established_d    = established_q;
    balance_d        = balance_q;
    yes_d            = yes_q;
    heard_d          = heard_q;
    accepted_d       = accepted_q;
    heard_settled_d  = heard_settled_q;
    heard_reference_d = heard_reference_q;
    members_d        = members_q;
    tx_vector_d      = tx_vector_q;
    minority_d       = 1'b0;
    majority_d       = 1'b0;
    status_d         = '0;
    status_d.members = members_q;

    // Note full cycles and full cycles begun in normal operation
    if (tb_i.running && tb_i.cycle_start) begin
      full_d         = 1'b1;
      normal_start_d = normal_now;
    end

    // Send the vector from the second full cycle in normal operation
    if (tb_i.running && tb_i.nit_start && full_q && normal_start_q && normal_now) begin
      flag_d = 1'b1;
    end
    if (!normal_now) begin
      flag_d = 1'b0;
    end

    // Close the cycle
    if (close) begin
      members_d         = resolved;
      tx_vector_d       = rx_q;
      rx_d              = '0;
      voted_d           = '0;
      last_voted_d      = voted_q;
      established_d     = established_q | resolved;
      heard_d           = '0;
      heard_settled_d   = '0;
      heard_reference_d = '0;
      accepted_d        = '0;
      balance_d         = '{default: '0};
      yes_d             = '{default: '0};
      minority_d        = tested && in_minority;
      majority_d        = tested && !in_minority;
      status_d.update   = 1'b1;
      status_d.changed  = resolved != members_q;
      status_d.minority = tested && in_minority && poc_i.state == POC_NORMAL_ACTIVE;
      status_d.members  = resolved;
    end

    // Count reception, the accepted nodes, and the heard nodes of both references. A node
    // that votes in this cycle is accepted even outside the reference, so that one faulty
    // voter alone in V(c - 1) cannot outweigh it.
    if (counted) begin
      rx_d = rx_d | sender_bit;
      if ((reference[sender] || frame_evt_i.header.membership) && !accepted_q[sender] &&
          sender != cfg_i.node_id) begin
        accepted_d[sender] = 1'b1;
        heard_d = heard_d + CountW'(1);
      end
      if (settled_reference[sender] && !rx_q[sender]) begin
        heard_settled_d = heard_settled_d + CountW'(1);
      end
      if (reference[sender] && !rx_q[sender]) begin
        heard_reference_d = heard_reference_d + CountW'(1);
      end
    end

    // Add one vote on every node but the sender
    if (vote) begin
      voted_d[sender] = 1'b1;
      for (int unsigned i = 0; i < MaxNodes; i++) begin
        if (NodeW'(i) != sender) begin
          if (frame_evt_i.vector[i]) begin
            balance_d[i] = balance_d[i] + signed'(VoteW'(1));
            if (yes_d[i] < YesQuorum) begin
              yes_d[i] = yes_d[i] + YesW'(1);
            end
          end else begin
            balance_d[i] = balance_d[i] - signed'(VoteW'(1));
          end
        end
      end
    end

    // Start again when the schedule stops, and show the cleared M
    if (!tb_i.running) begin
      full_d         = 1'b0;
      normal_start_d = 1'b0;
      flag_d         = 1'b0;
      rx_d           = '0;
      voted_d        = '0;
      last_voted_d   = '0;
      established_d  = '0;
      heard_d        = '0;
      heard_settled_d = '0;
      heard_reference_d = '0;
      accepted_d     = '0;
      balance_d      = '{default: '0};
      yes_d          = '{default: '0};
      members_d      = '0;
      tx_vector_d    = '0;
      if (members_q != '0) begin
        status_d.update  = 1'b1;
        status_d.changed = 1'b1;
        status_d.members = '0;
      end
    end
  end

  // Count both sets in two stages, settled long before the next cycle end
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      settled_bytes_q   <= '{default: '0};
      reference_bytes_q <= '{default: '0};
      settled_count_q   <= '0;
      reference_count_q <= '0;
    end else begin
      for (int unsigned b = 0; b < MaxNodes / 8; b++) begin
        settled_bytes_q[b]   <= 4'($countones(settled_reference[8*b+:8]));
        reference_bytes_q[b] <= 4'($countones(reference[8*b+:8]));
      end
      settled_count_q <= CountW'(settled_bytes_q[0]) + CountW'(settled_bytes_q[1]) +
          CountW'(settled_bytes_q[2]) + CountW'(settled_bytes_q[3]) +
          CountW'(settled_bytes_q[4]) + CountW'(settled_bytes_q[5]) +
          CountW'(settled_bytes_q[6]) + CountW'(settled_bytes_q[7]);
      reference_count_q <= CountW'(reference_bytes_q[0]) + CountW'(reference_bytes_q[1]) +
          CountW'(reference_bytes_q[2]) + CountW'(reference_bytes_q[3]) +
          CountW'(reference_bytes_q[4]) + CountW'(reference_bytes_q[5]) +
          CountW'(reference_bytes_q[6]) + CountW'(reference_bytes_q[7]);
    end
  end

  // Register state
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      running_q      <= 1'b0;
      full_q         <= 1'b0;
      normal_start_q <= 1'b0;
      flag_q         <= 1'b0;
      armed_q        <= 1'b0;
      close_timer_q  <= '0;
      rx_q           <= '0;
      voted_q        <= '0;
      last_voted_q   <= '0;
      established_q  <= '0;
      balance_q      <= '{default: '0};
      yes_q          <= '{default: '0};
      heard_q        <= '0;
      heard_settled_q <= '0;
      heard_reference_q <= '0;
      accepted_q     <= '0;
      members_q      <= '0;
      tx_vector_q    <= '0;
      minority_q     <= 1'b0;
      majority_q     <= 1'b0;
      status_q       <= '0;
    end else begin
      running_q      <= tb_i.running;
      full_q         <= full_d;
      normal_start_q <= normal_start_d;
      flag_q         <= flag_d;
      armed_q        <= armed_d;
      close_timer_q  <= close_timer_d;
      rx_q           <= rx_d;
      voted_q        <= voted_d;
      last_voted_q   <= last_voted_d;
      established_q  <= established_d;
      balance_q      <= balance_d;
      yes_q          <= yes_d;
      heard_q        <= heard_d;
      heard_settled_q <= heard_settled_d;
      heard_reference_q <= heard_reference_d;
      accepted_q     <= accepted_d;
      members_q      <= members_d;
      tx_vector_q    <= tx_vector_d;
      minority_q     <= minority_d;
      majority_q     <= majority_d;
      status_q       <= status_d;
    end
  end

  assign tx_vector_o = tx_vector_q;
  assign mem_flag_o  = flag_q;
  assign minority_o  = minority_q;
  assign majority_o  = majority_q;

  assign status_o    = status_q;

`ifndef STG_NO_ASSERT
  // Check the cycle end against the frame events and the counts
  `STG_ASSERT(NoFrameAtClose, !(close && counted))
  `STG_ASSERT(OneCliqueResult, !(minority_o && majority_o))
  `STG_ASSERT(HeardWithinSettled, heard_settled_q <= settled_count_q)
  `STG_ASSERT(HeardWithinReference, heard_reference_q <= reference_count_q)
  `STG_ASSERT(HeardSettledMatch, heard_settled_q == CountW'($countones(rx_q & settled_reference)))
  `STG_ASSERT(HeardAcceptedMatch, heard_q == CountW'($countones(accepted_q)))
  `STG_ASSERT(AcceptedHeard, (accepted_q & ~rx_q) == '0)
  `STG_ASSERT(ReferenceHeardAccepted, (rx_q & reference & ~accepted_q) == '0)
  `STG_ASSERT(HeardReferenceCount, heard_reference_q == CountW'($countones(rx_q & reference)))
  `STG_ASSERT(VotersOnlyWhenRunning, !running_q |-> last_voted_q == '0)
  `STG_ASSERT(FlagWhileRunning, !tb_i.running |=> !mem_flag_o)
  `STG_ASSERT(MembersOnlyWhenRunning, !running_q |-> members_q == '0)
  `STG_ASSERT(EstablishedOnlyWhenRunning, !running_q |-> established_q == '0)
  `STG_ASSERT(MembersEstablished, (members_q & ~established_q) == '0)
  `STG_ASSERT(StatusShowsMembers, status_o.members == members_q)
`endif

endmodule
