module qh_wstore_checker
  import qh_pkg::*;
#(
    parameter int unsigned ProjectedAddrBits = 8
) (
    input logic clk,
    input logic rst_n,

    // weight read
    input logic     req,
    input channel_t channel,
    input beat_t    beat,
    input logic     rvalid,
    input logic     s1_valid,
    input slot_t    s1_slot,
    input logic     s1_projected,
    input logic     s1_bank,

    // bank bits
    input logic  [NumSlots-1:0] use_projected,
    input logic  [NumSlots-1:0] active_bank,
    input logic                 commit_pending,
    input slot_t                commit_pending_slot,
    input logic  [NumSlots-1:0] revert_pending,

    // staging groups
    input logic                       st_wr,
    input logic                       group_req,
    input logic                       busy,
    input logic                       group_pending,
    input logic                       group_start,
    input logic                       group_complete,
    input logic                       group_active,
    input logic                       group_done,
    input channel_t                   group_channel,
    input logic                       inside_group_channel,
    input logic     [NumChannels-1:0] loaded,

    // projector port
    input logic         lock_req,
    input channel_t     lock_req_channel,
    input logic         lock_gnt,
    input logic         unlock,
    input wstore_lock_e lock_state,
    input channel_t     lock_channel,
    input logic         lock_loaded,
    input logic         q_req,
    input beat_t        q_beat,
    input logic         q_gnt,
    input logic         q_rvalid,
    input logic         p_req,
    input slot_t        p_slot,
    input beat_t        p_beat,
    input weight_row_t  p_wdata,
    input logic         p_gnt,
    input logic         bshift_wr,
    input slot_t        bshift_slot,
    input logic         commit_req,
    input logic         commit_done,
    input logic         boundary,

    // ram writes
    input logic                         projected_write,
    input logic [ProjectedAddrBits-1:0] projected_addr,

    // host window
    input logic host_req,
    input logic host_rvalid,
    input logic host_pending
);

  localparam beat_t LastBeat = beat_t'(BeatsPerChannel - 1);

  // weight read latency
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> ##WeightReadLatency rvalid);

  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> $past(req, WeightReadLatency));

  // bank stable within spectrum
  a_bank_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !boundary |=> $stable(
      use_projected
  ) && $stable(
      active_bank
  ));

  // a projected read takes the bank that the latched bits show from the next cycle
  a_read_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid && s1_projected |-> use_projected[s1_slot] && active_bank[s1_slot] == s1_bank);

  a_revert_applied :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |=> (use_projected & $past(
      revert_pending
  )) == '0);

  a_commit_done_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> $past(
      boundary
  ) && $past(
      commit_pending
  ));

  a_commit_single :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |-> !commit_pending);

  // staging groups
  a_stage_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) st_wr |-> !busy);

  a_group_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) group_req |-> !busy);

  a_group_outside_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_start |-> !inside_group_channel && !(req && channel == group_channel && beat != LastBeat));

  a_group_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) group_start |-> group_pending);

  a_group_done :
  assert property (@(posedge clk) disable iff (!rst_n) group_complete |=> group_done);

  a_group_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) group_done |-> busy || $past(busy));

  // projector lock
  a_lock_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_req && !lock_gnt |=> lock_req && $stable(
      lock_req_channel
  ));

  a_lock_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_req |-> lock_state != LockHeld || lock_gnt);

  a_unlock_held :
  assert property (@(posedge clk) disable iff (!rst_n) unlock |-> lock_state == LockHeld);

  a_lock_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_state != LockIdle |-> !(group_active && group_channel == lock_channel));

  a_lock_loaded_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_state == LockHeld |-> lock_loaded == loaded[lock_channel]);

  a_q_req_locked :
  assert property (@(posedge clk) disable iff (!rst_n) q_req |-> lock_state == LockHeld);

  a_q_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) q_req && !q_gnt |=> q_req && $stable(
      q_beat
  ));

  a_q_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) q_gnt |=> q_rvalid);

  a_p_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_req && !p_gnt |=> p_req && $stable(
      p_slot
  ) && $stable(
      p_beat
  ) && $stable(
      p_wdata
  ));

  // idle bank writes only
  a_projected_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      projected_write |->
      projected_addr[ProjectedAddrBits-1] != active_bank[projected_addr[ProjectedAddrBits-2-:SlotWidth]]);

  a_p_write_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_req |-> !(commit_pending && commit_pending_slot == p_slot));

  a_bshift_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      bshift_wr |-> !(commit_pending && commit_pending_slot == bshift_slot));

  // host window
  a_host_single :
  assert property (@(posedge clk) disable iff (!rst_n) host_req |-> !host_pending);

  a_host_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) host_rvalid |-> !host_pending);

endmodule
