// Channel loader p2 lane map

module alf_loader_map #(
    parameter int NUM_LANES = 32,
    parameter int P_WIDTH = 13,
    localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1,
    localparam int M_W = $clog2(NUM_LANES + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic [  P_WIDTH-1:0]             p,
    input  logic [      M_W-1:0]             windows,
    output logic                             done,
    output logic [NUM_LANES-1:0][LANE_W-1:0] source
);

  typedef enum logic [1:0] {
    MAP_IDLE,
    MAP_REDUCE,
    MAP_BUILD
  } map_state_e;

  localparam int SHIFT_W = $clog2(P_WIDTH);

  map_state_e                   state;
  logic       [    P_WIDTH-1:0] residue;
  logic       [    SHIFT_W-1:0] shift;
  logic       [        M_W-1:0] lane;
  logic       [        M_W-1:0] window;
  logic       [        M_W-1:0] count;
  logic       [P_WIDTH+M_W-1:0] scaled;
  logic       [          M_W:0] lane_sum;

  assign scaled   = (P_WIDTH + M_W)'(count) << shift;
  assign lane_sum = {1'b0, lane} + {1'b0, residue[M_W-1:0]};

  // Reduce P modulo M by shifted subtraction, then walk v = 0..M-1 with lane += P mod M
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= MAP_IDLE;
      done <= 1'b0;
      residue <= '0;
      shift <= '0;
      lane <= '0;
      window <= '0;
      count <= '0;
    end else if (start) begin
      state <= MAP_REDUCE;
      done <= 1'b0;
      residue <= p;
      shift <= SHIFT_W'(P_WIDTH - 1);
      count <= windows;
      lane <= '0;
      window <= '0;
    end else begin
      case (state)
        MAP_REDUCE: begin
          if ((P_WIDTH + M_W)'(residue) >= scaled) residue <= residue - P_WIDTH'(scaled);
          if (shift == '0) state <= MAP_BUILD;
          else shift <= shift - SHIFT_W'(1);
        end
        MAP_BUILD: begin
          window <= window + M_W'(1);
          lane   <= (lane_sum >= {1'b0, count}) ? M_W'(lane_sum - {1'b0, count}) : M_W'(lane_sum);
          if (window == count - M_W'(1)) begin
            state <= MAP_IDLE;
            done  <= 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Record which window feeds each lane
  always_ff @(posedge clk) begin
    if (state == MAP_BUILD) source[lane[LANE_W-1:0]] <= window[LANE_W-1:0];
  end

`ifndef SYNTHESIS
  a_windows_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start |-> windows != '0 && 32'(windows) <= NUM_LANES);
  a_residue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == MAP_BUILD |-> residue < P_WIDTH'(count));
  // A map leaves reset idle and not done, so no copy starts before its lanes are built
  a_reset_idle :
  assert property (@(posedge clk) $rose(rst_n) |-> state == MAP_IDLE && !done);
`endif

endmodule
