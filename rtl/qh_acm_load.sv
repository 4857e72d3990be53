module qh_acm_load
  import qh_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       load,
    input  logic       [ NumSlots-1:0] load_mask,
    input  logic                       swap,
    output logic                       rd_en,
    output slot_t                      rd_slot,
    output beat_t                      rd_beat,
    input  beat_data_t                 rd_data,
    output logic                       next_ready,
    output slot_t                      next_slot,
    output sample_t    [NumInputs-1:0] vector,
    output logic                       idle
);

  localparam beat_t LastBeat = beat_t'(BeatsPerChannel - 1);

  function automatic slot_t lowest_slot(logic [NumSlots-1:0] mask);
    slot_t result;
    result = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (mask[s]) begin
        result = slot_t'(s);
      end
    end
    return result;
  endfunction

  logic [NumSlots-1:0] todo_q;
  logic loading_q;
  beat_t beat_q;
  slot_t slot_q;
  logic next_full_q;
  logic start_load;
  logic [SnapReadLatency-1:0] return_valid_q;
  beat_t [SnapReadLatency-1:0] return_beat_q;
  sample_t [NumInputs-1:0] next_q;
  sample_t [NumInputs-1:0] vector_q;

  // prefetch one vector ahead
  assign start_load = !loading_q && !next_full_q && (return_valid_q == '0) && (todo_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      todo_q         <= '0;
      loading_q      <= 1'b0;
      beat_q         <= '0;
      slot_q         <= '0;
      next_full_q    <= 1'b0;
      return_valid_q <= '0;
      return_beat_q  <= '0;
    end else begin
      if (load) begin
        todo_q <= load_mask;
      end else if (start_load) begin
        todo_q[lowest_slot(todo_q)] <= 1'b0;
      end

      if (start_load) begin
        loading_q <= 1'b1;
        slot_q    <= lowest_slot(todo_q);
        beat_q    <= '0;
      end else if (loading_q) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == LastBeat) begin
          loading_q <= 1'b0;
        end
      end

      return_valid_q <= {return_valid_q[SnapReadLatency-2:0], loading_q};
      return_beat_q  <= {return_beat_q[SnapReadLatency-2:0], beat_q};

      if (return_valid_q[SnapReadLatency-1] && return_beat_q[SnapReadLatency-1] == LastBeat) begin
        next_full_q <= 1'b1;
      end else if (swap) begin
        next_full_q <= 1'b0;
      end
    end
  end

  // vector buffers
  always_ff @(posedge clk) begin
    if (return_valid_q[SnapReadLatency-1]) begin
      next_q[return_beat_q[SnapReadLatency-1]*InputsPerBeat+:InputsPerBeat] <= rd_data;
    end
    if (swap) begin
      vector_q <= next_q;
    end
  end

  assign rd_en      = loading_q && rst_n;
  assign rd_slot    = slot_q;
  assign rd_beat    = beat_q;
  assign next_ready = next_full_q;
  assign next_slot  = slot_q;
  assign vector     = vector_q;
  assign idle       = !loading_q && (return_valid_q == '0);

endmodule
