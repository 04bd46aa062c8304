// Channel buffers

module alf_chan_buf
  import alf_pkg::*;
  import alf_engine_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes)),
    localparam int DEPTH = int'(CFG.k_max / (4 * CFG.num_lanes)),
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int DATA_W = NUM_LANES * STEP_W,
    localparam int WIN_W = $clog2(NUM_LANES + 1),
    localparam int ITEM_W = 4 * CH_W
) (
    input logic clk,
    input logic rst_n,

    // Loader rows
    input logic              ld_we,
    input logic              ld_slot,
    input logic [ ROW_W-1:0] ld_row,
    input logic [   K_W-1:0] ld_quads,
    input logic [DATA_W-1:0] ld_data,

    // Decode reads at the address stage, one forward and one backward step per cycle
    input logic             rd_en,
    input logic             rd_slot,
    input logic             rd_warm,
    input logic             rd_second,
    input logic             rd_d2,
    input logic [  K_W-1:0] rd_step,
    input logic [  K_W-1:0] blk_steps,
    input logic [  K_W-1:0] blk_quads,
    input logic [WIN_W-1:0] windows,
    input logic [WIN_W-1:0] p_mod_m,

    // Lane inputs at the lane stage, {p1, s} in D1 and {p2, 0} in D2 for both trellis steps
    output logic [NUM_LANES-1:0][ITEM_W-1:0] fwd_item,
    output logic [NUM_LANES-1:0][ITEM_W-1:0] bwd_item
);

  localparam int NUM_SLOTS = 2;
  localparam int SHIFT_W = $clog2(NUM_LANES);

  typedef logic [NUM_LANES-1:0][ITEM_W-1:0] item_row_t;

  logic [NUM_SLOTS-1:0][1:0] ram_en;
  logic [NUM_SLOTS-1:0][1:0] ram_we;
  logic [NUM_SLOTS-1:0][1:0][ADDR_W-1:0] ram_addr;
  logic [NUM_SLOTS-1:0][1:0][DATA_W-1:0] ram_rdata;

  logic ld_upper;
  logic [K_W-1:0] ld_addr;
  logic [K_W-1:0] lower_addr;
  logic [K_W-1:0] upper_addr;
  logic [WIN_W-1:0] warm_shift;
  logic [WIN_W-1:0] fwd_rot;
  logic [WIN_W-1:0] bwd_rot;
  logic rd_en_q;
  logic rd_slot_q;
  logic rd_upper_fwd_q;
  logic rd_d2_q;
  logic [WIN_W-1:0] fwd_rot_q;
  logic [WIN_W-1:0] bwd_rot_q;
  logic [DATA_W-1:0] fwd_row;
  logic [DATA_W-1:0] bwd_row;
  item_row_t item_fwd;
  item_row_t item_bwd;

  // Move lane (j + amount) mod M to lane j, as one shift down and one shift up that wraps
  function automatic item_row_t rotate(item_row_t row, logic [WIN_W-1:0] amount,
                                       logic [WIN_W-1:0] m);
    item_row_t direct;
    item_row_t wrap;
    item_row_t result;
    logic [WIN_W-1:0] wrap_amount;
    wrap_amount = m - amount;
    direct = row;
    wrap = row;
    for (int b = 0; b < SHIFT_W; b++) begin
      for (int j = 0; j < NUM_LANES; j++) begin
        if (amount[b]) direct[j] = (j + (1 << b) < NUM_LANES) ? direct[j+(1<<b)] : '0;
      end
      for (int j = NUM_LANES - 1; j >= 0; j--) begin
        if (wrap_amount[b]) wrap[j] = (j >= (1 << b)) ? wrap[j-(1<<b)] : '0;
      end
    end
    for (int j = 0; j < NUM_LANES; j++) begin
      if (WIN_W'(j) >= m) result[j] = '0;
      else if (WIN_W'(j) < wrap_amount) result[j] = direct[j];
      else result[j] = wrap[j];
    end
    return result;
  endfunction

  // Split a loader row into the lower or upper half of the window
  assign ld_upper = (K_W'(ld_row) >= ld_quads);
  assign ld_addr  = ld_upper ? (K_W'(ld_row) - ld_quads) : K_W'(ld_row);

  // Pick one row of each half, W-8+c and 7-c in warm-up cycle c
  always_comb begin
    if (rd_warm) begin
      lower_addr = K_W'(WARM_STEPS - 1) - rd_step;
      upper_addr = blk_quads - K_W'(WARM_STEPS) + rd_step;
    end else if (rd_second) begin
      lower_addr = blk_steps - K_W'(1) - rd_step;
      upper_addr = rd_step - blk_quads;
    end else begin
      lower_addr = rd_step;
      upper_addr = blk_quads - K_W'(1) - rd_step;
    end
  end

  // Take the neighbouring window in warm-up: lane j - r forward and j + r backward, modulo M
  assign warm_shift = rd_d2 ? p_mod_m : WIN_W'(1);
  assign fwd_rot = rd_warm ? windows - warm_shift : '0;
  assign bwd_rot = rd_warm ? warm_shift : '0;

  // Drive the four RAMs
  always_comb begin
    for (int b = 0; b < NUM_SLOTS; b++) begin
      for (int h = 0; h < 2; h++) begin
        if (ld_we && ld_slot == 1'(b)) begin
          ram_en[b][h]   = (ld_upper == 1'(h));
          ram_we[b][h]   = 1'b1;
          ram_addr[b][h] = ADDR_W'(ld_addr);
        end else begin
          ram_en[b][h]   = rd_en && rd_slot == 1'(b);
          ram_we[b][h]   = 1'b0;
          ram_addr[b][h] = (h == 0) ? ADDR_W'(lower_addr) : ADDR_W'(upper_addr);
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_SLOTS; b++) begin : g_slot
    for (genvar h = 0; h < 2; h++) begin : g_half
      alf_ram_sp #(
          .WIDTH(DATA_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[b][h]),
          .we   (ram_we[b][h]),
          .addr (ram_addr[b][h]),
          .wdata(ld_data),
          .rdata(ram_rdata[b][h])
      );
    end
  end

  // Hold the read selection for the data stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_en_q <= 1'b0;
    else rd_en_q <= rd_en;
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_slot_q <= rd_slot;
      rd_upper_fwd_q <= rd_warm || rd_second;
      rd_d2_q <= rd_d2;
      fwd_rot_q <= fwd_rot;
      bwd_rot_q <= bwd_rot;
    end
  end

  // Route the halves to the two recursions
  assign fwd_row = rd_upper_fwd_q ? ram_rdata[rd_slot_q][1] : ram_rdata[rd_slot_q][0];
  assign bwd_row = rd_upper_fwd_q ? ram_rdata[rd_slot_q][0] : ram_rdata[rd_slot_q][1];

  // Keep the fields of the constituent, parity above the systematic value
  always_comb begin
    item_fwd = '0;
    item_bwd = '0;
    for (int j = 0; j < NUM_LANES; j++) begin
      for (int i = 0; i < 2; i++) begin
        if (rd_d2_q) begin
          item_fwd[j][i*2*CH_W+CH_W+:CH_W] = fwd_row[j*STEP_W+i*POS_W+2*CH_W+:CH_W];
          item_bwd[j][i*2*CH_W+CH_W+:CH_W] = bwd_row[j*STEP_W+i*POS_W+2*CH_W+:CH_W];
        end else begin
          item_fwd[j][i*2*CH_W+:2*CH_W] = fwd_row[j*STEP_W+i*POS_W+:2*CH_W];
          item_bwd[j][i*2*CH_W+:2*CH_W] = bwd_row[j*STEP_W+i*POS_W+:2*CH_W];
        end
      end
    end
  end

  // Register the rotated items for the lanes
  always_ff @(posedge clk) begin
    if (rd_en_q) begin
      fwd_item <= rotate(item_fwd, fwd_rot_q, windows);
      bwd_item <= rotate(item_bwd, bwd_rot_q, windows);
    end
  end

`ifndef SYNTHESIS
  a_no_load_into_decode :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_we && rd_en) |-> (ld_slot != rd_slot))
  else $error("alf_chan_buf: load and decode on the same buffer");

  a_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> (lower_addr < blk_quads && upper_addr < blk_quads))
  else $error("alf_chan_buf: read row outside the window half");

  a_warm_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rd_en && rd_warm) |-> (blk_quads >= K_W'(WARM_STEPS) && rd_step < K_W'(WARM_STEPS)))
  else $error("alf_chan_buf: warm-up read %0d outside the window halves", rd_step);

  a_rotation_warm_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> (rd_warm ? (fwd_rot < windows && bwd_rot < windows && bwd_rot != '0) :
                         (fwd_rot == '0 && bwd_rot == '0)))
  else
    $error(
        "alf_chan_buf: channel rotation %0d/%0d in a %s step",
        fwd_rot,
        bwd_rot,
        rd_warm ? "warm-up" : "window"
    );

  // Check the idle lanes at the lane stage against the window count of their read
  logic [WIN_W-1:0] item_windows;
  logic idle_item_set;

  always_ff @(posedge clk) begin
    if (rd_en_q) item_windows <= windows;
  end

  always_comb begin
    idle_item_set = 1'b0;
    for (int j = 0; j < NUM_LANES; j++) begin
      if (WIN_W'(j) >= item_windows && (fwd_item[j] != '0 || bwd_item[j] != '0))
        idle_item_set = 1'b1;
    end
  end

  a_idle_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rd_en_q) |-> !idle_item_set)
  else
    $error(
        "alf_chan_buf: idle lane at or above window count %0d takes a channel item", item_windows
    );

  a_load_row :
  assert property (@(posedge clk) disable iff (!rst_n) ld_we |-> (ld_addr < K_W'(DEPTH)))
  else $error("alf_chan_buf: load row %0d beyond depth", ld_row);
`endif

endmodule
