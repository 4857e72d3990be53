module qh_wstore_stage
  import qh_pkg::*;
#(
    parameter int unsigned StageBeats = NumBeams * NumInputs / 2 + 1
) (
    input logic clk,
    input logic rst_n,

    // staging writes
    input logic                          st_wr,
    input logic [$clog2(StageBeats)-1:0] st_index,
    input logic [      AxiDataWidth-1:0] st_data,

    // group request
    input  logic     group_req,
    input  channel_t group_req_channel,
    output logic     busy,

    // group progress
    input  logic                              start_block,
    input  logic        [BeatsPerChannel-1:0] row_take,
    input  logic                              shift_take,
    output logic                              group_pending,
    output logic                              group_active,
    output logic                              group_start,
    output logic                              group_complete,
    output channel_t                          group_channel,
    output logic        [BeatsPerChannel-1:0] row_written,
    output logic                              shift_written,
    output weight_row_t [BeatsPerChannel-1:0] stage_rows,
    output shift_word_t                       stage_shift,

    // loaded channels
    output logic [NumChannels-1:0] loaded,
    output logic                   group_done
);

  localparam int unsigned WordsPerBeat = 2;
  localparam int unsigned WordWidth = 32;
  localparam int unsigned ImagLsb = 16;
  localparam int unsigned ShiftBeat = StageBeats - 1;

  typedef enum logic [1:0] {
    GroupIdle,
    GroupPending,
    GroupActive
  } group_state_e;

  group_state_e state;
  logic [BeatsPerChannel-1:0] rows_done;
  logic shift_done;

  // in the staging buffer, beat k holds words 2k and 2k+1, and word b*32+i is weight (b, i)
  always_ff @(posedge clk) begin
    if (st_wr) begin
      if (32'(st_index) == ShiftBeat) begin
        stage_shift <= st_data[WordWidth-1:0];
      end else begin
        for (int half = 0; half < WordsPerBeat; half++) begin
          stage_rows[st_index[3:2]][{
            st_index[6:4], st_index[1:0], half[0]
          }] <=
          '{
              im: st_data[half*WordWidth+ImagLsb+:WeightWidth],
              re: st_data[half*WordWidth+:WeightWidth]
          };
        end
      end
    end
  end

  // group sequencing
  assign group_pending = state == GroupPending;
  assign group_active = state == GroupActive;
  assign group_start = group_pending && !start_block;
  assign group_complete = group_active && &(rows_done | row_take) && (shift_done || shift_take);
  assign busy = !rst_n || state != GroupIdle;
  assign row_written = rows_done;
  assign shift_written = shift_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= GroupIdle;
      rows_done <= '0;
      shift_done <= 1'b0;
    end else begin
      case (state)
        GroupIdle: begin
          if (group_req) begin
            state <= GroupPending;
          end
        end
        GroupPending: begin
          if (group_start) begin
            state <= GroupActive;
          end
        end
        default: begin
          if (group_complete) begin
            state <= GroupIdle;
          end
        end
      endcase

      if (group_start) begin
        rows_done  <= '0;
        shift_done <= 1'b0;
      end else begin
        rows_done  <= rows_done | row_take;
        shift_done <= shift_done || shift_take;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == GroupIdle && group_req) begin
      group_channel <= group_req_channel;
    end
  end

  // loaded bits and completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= '0;
      group_done <= 1'b0;
    end else begin
      if (group_complete) begin
        loaded[group_channel] <= 1'b1;
      end
      group_done <= group_complete;
    end
  end

endmodule
