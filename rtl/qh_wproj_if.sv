interface qh_wproj_if;
  import qh_pkg::*;

  // lock the channel against weight-load groups; the grant returns its shift word and loaded bit
  logic lock_req;
  channel_t lock_channel;
  logic lock_gnt;
  shift_word_t lock_shift;
  logic lock_loaded;
  logic unlock;

  // quiescent rows of the locked channel, held until granted, data rvalid later
  logic q_req;
  beat_t q_beat;
  logic q_gnt;
  logic q_rvalid;
  weight_row_t q_rdata;

  // rows and shift word of the slot's idle bank
  logic p_req;
  slot_t p_slot;
  beat_t p_beat;
  weight_row_t p_wdata;
  logic p_gnt;
  logic bshift_wr;
  slot_t bshift_slot;
  shift_word_t bshift_data;

  // commit, decided at the next spectrum boundary
  logic commit_req;
  slot_t commit_slot;
  gen_t commit_gen;
  logic commit_quiescent;
  logic commit_done;
  logic commit_applied;

  modport proj(
      output lock_req, lock_channel, unlock, q_req, q_beat, p_req, p_slot, p_beat, p_wdata,
      output bshift_wr, bshift_slot, bshift_data, commit_req, commit_slot, commit_gen,
      output commit_quiescent,
      input lock_gnt, lock_shift, lock_loaded, q_gnt, q_rvalid, q_rdata, p_gnt, commit_done,
      input commit_applied
  );
  modport wstore(
      input lock_req, lock_channel, unlock, q_req, q_beat, p_req, p_slot, p_beat, p_wdata,
      input bshift_wr, bshift_slot, bshift_data, commit_req, commit_slot, commit_gen,
      input commit_quiescent,
      output lock_gnt, lock_shift, lock_loaded, q_gnt, q_rvalid, q_rdata, p_gnt, commit_done,
      output commit_applied
  );
  modport monitor(input commit_req, commit_slot, commit_done, commit_applied);
endinterface
