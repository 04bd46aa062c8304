// Class crossbar and window rotation

module alf_bank_net
  import alf_pkg::*;
#(
    parameter int NUM_LANES = 32,
    parameter int WIDTH = EXT_ELEM_W,
    parameter bit WRITE = 1'b0,
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [WIN_W-1:0]                           windows,
    input  logic                                       in_valid,
    input  logic [      3:0][          1:0]            sel_cls,
    input  logic [      3:0][    WIN_W-1:0]            sel_rot,
    input  logic [      3:0][NUM_LANES-1:0][WIDTH-1:0] in_data,
    output logic                                       out_valid,
    output logic [      3:0][NUM_LANES-1:0][WIDTH-1:0] out_data,
    output logic [      3:0]                           out_we
);

  localparam int NUM_PORTS = 4;
  localparam int SHIFT_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;

  typedef logic [NUM_LANES-1:0][WIDTH-1:0] row_t;

  // Shift a row toward lower lanes, filling with zeros
  function automatic row_t shift_down(row_t row, logic [SHIFT_W-1:0] amount);
    row_t stage;
    stage = row;
    for (int b = 0; b < SHIFT_W; b++) begin
      if (amount[b]) begin
        for (int j = 0; j < NUM_LANES; j++) begin
          stage[j] = (j + (1 << b) < NUM_LANES) ? stage[j+(1<<b)] : '0;
        end
      end
    end
    return stage;
  endfunction

  // Shift a row toward higher lanes, filling with zeros
  function automatic row_t shift_up(row_t row, logic [SHIFT_W-1:0] amount);
    row_t stage;
    stage = row;
    for (int b = 0; b < SHIFT_W; b++) begin
      if (amount[b]) begin
        for (int j = NUM_LANES - 1; j >= 0; j--) begin
          stage[j] = (j >= (1 << b)) ? stage[j-(1<<b)] : '0;
        end
      end
    end
    return stage;
  endfunction

  // Rotation split into two zero-filling shifts. A lane whose source index stays below M takes
  // the direct shift, and the others take the shift by M - rot, which wraps them around M.
  row_t [NUM_PORTS-1:0] source_row;
  logic [NUM_PORTS-1:0][WIN_W-1:0] source_rot;
  logic [NUM_PORTS-1:0] source_sel;
  logic [NUM_PORTS-1:0][WIN_W-1:0] wrap_amount;
  row_t [NUM_PORTS-1:0] direct_row;
  row_t [NUM_PORTS-1:0] wrap_row;
  row_t [NUM_PORTS-1:0] next_data;

  if (WRITE) begin : g_write

    // Pick the lowest port of each class
    always_comb begin
      for (int c = 0; c < NUM_PORTS; c++) begin
        source_row[c] = in_data[NUM_PORTS-1];
        source_rot[c] = sel_rot[NUM_PORTS-1];
        source_sel[c] = 1'b0;
        for (int p = NUM_PORTS - 1; p >= 0; p--) begin
          if (sel_cls[p] == 2'(c)) begin
            source_row[c] = in_data[p];
            source_rot[c] = sel_rot[p];
            source_sel[c] = 1'b1;
          end
        end
      end
    end

    // Rotate lane j to lane (j + rot) mod M
    always_comb begin
      for (int c = 0; c < NUM_PORTS; c++) begin
        wrap_amount[c] = windows - source_rot[c];
        direct_row[c] = shift_up(source_row[c], source_rot[c][SHIFT_W-1:0]);
        wrap_row[c] = shift_down(source_row[c], wrap_amount[c][SHIFT_W-1:0]);
        for (int i = 0; i < NUM_LANES; i++) begin
          if (WIN_W'(i) >= windows) next_data[c][i] = '0;
          else if (WIN_W'(i) >= source_rot[c]) next_data[c][i] = direct_row[c][i];
          else next_data[c][i] = wrap_row[c][i];
        end
      end
    end

  end else begin : g_read

    // Pick the class row of each port
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        source_row[p] = in_data[sel_cls[p]];
        source_rot[p] = sel_rot[p];
        source_sel[p] = 1'b0;
      end
    end

    // Rotate lane (j + rot) mod M to lane j
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        wrap_amount[p] = windows - source_rot[p];
        direct_row[p] = shift_down(source_row[p], source_rot[p][SHIFT_W-1:0]);
        wrap_row[p] = shift_up(source_row[p], wrap_amount[p][SHIFT_W-1:0]);
        for (int j = 0; j < NUM_LANES; j++) begin
          if (WIN_W'(j) >= windows) next_data[p][j] = '0;
          else if (WIN_W'(j) < wrap_amount[p]) next_data[p][j] = direct_row[p][j];
          else next_data[p][j] = wrap_row[p][j];
        end
      end
    end

  end

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_we <= '0;
    end else begin
      out_valid <= in_valid;
      out_we <= in_valid ? source_sel : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) out_data <= next_data;
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_LANES >= 1 && (1 << SHIFT_W) >= NUM_LANES)
    else $fatal(1, "alf_bank_net: bad NUM_LANES %0d", NUM_LANES);
  end

  a_windows_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> (windows >= WIN_W'(1) && 32'(windows) <= NUM_LANES))
  else $error("alf_bank_net: windows %0d outside 1..%0d", windows, NUM_LANES);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rot_check
    a_rot_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (sel_rot[p] < windows))
    else $error("alf_bank_net: port %0d rotation %0d not below %0d", p, sel_rot[p], windows);
  end

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));

  if (!WRITE) begin : g_read_check
    a_we_write_only :
    assert property (@(posedge clk) disable iff (!rst_n) out_we == '0);
  end

  a_we_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (out_we != '0) |-> out_valid);
`endif

endmodule
