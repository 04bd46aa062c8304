// Channel loader and corner turn

module alf_chan_loader
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_ENGINES = int'(CFG.num_engines),
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int ROW_W = $clog2(CFG.k_max / (2 * CFG.num_lanes))
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            grp_valid,
    output logic                            grp_ready,
    input  alf_grp_t                        grp,
    output logic     [     NUM_ENGINES-1:0] ld_valid,
    input  logic     [     NUM_ENGINES-1:0] ld_ready,
    output logic                            ld_sop,
    output logic                            ld_eop,
    output logic     [           ROW_W-1:0] ld_row,
    output logic     [NUM_LANES*STEP_W-1:0] ld_data,
    output alf_job_t                        ld_job
);

  localparam int NUM_BUFFERS = 2;
  localparam int OUT_DEPTH = 2;
  localparam int DEPTH = int'(CFG.k_max) / (2 * NUM_LANES);
  localparam int LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int M_W = $clog2(NUM_LANES + 1);
  localparam int STEPS_PER_GROUP = POS_PER_GROUP / 2;
  localparam int GSTEP_W = $clog2(STEPS_PER_GROUP + 1);

  typedef logic [NUM_LANES-1:0][STEP_W-1:0] row_t;

  // Rotate a row so that entry j comes from entry (j + amount) mod L
  function automatic row_t rotate_down(row_t value, logic [LANE_W-1:0] amount);
    row_t result;
    result = value;
    for (int b = 0; b < LANE_W; b++) begin
      if (amount[b]) begin
        row_t moved;
        for (int j = 0; j < NUM_LANES; j++) moved[j] = result[(j+(1<<b))%NUM_LANES];
        result = moved;
      end
    end
    return result;
  endfunction

  // Buffer ring
  logic                                                  fill_sel;
  logic                                                  copy_sel;
  logic                                                  job_sel;
  logic     [            1:0]                            full_count;
  alf_job_t                                              buffer_job     [NUM_BUFFERS];
  logic                                                  fill_started;

  // Fill position
  logic     [        M_W-1:0]                            fill_window;
  logic     [        ROW_W:0]                            fill_step;
  logic     [    GSTEP_W-1:0]                            group_step;

  // Bank ports
  logic     [NUM_BUFFERS-1:0][NUM_LANES-1:0]             bank_en;
  logic     [NUM_BUFFERS-1:0][NUM_LANES-1:0]             bank_we;
  logic     [NUM_BUFFERS-1:0][NUM_LANES-1:0][ ROW_W-1:0] bank_addr;
  logic     [NUM_BUFFERS-1:0][NUM_LANES-1:0][STEP_W-1:0] bank_wdata;
  logic     [NUM_BUFFERS-1:0][NUM_LANES-1:0][STEP_W-1:0] bank_rdata;

  // Lane maps
  logic     [NUM_BUFFERS-1:0]                            map_start;
  logic     [NUM_BUFFERS-1:0]                            map_done;
  logic     [NUM_BUFFERS-1:0][NUM_LANES-1:0][LANE_W-1:0] map_source;

  // Input stage
  logic                                                  input_enabled;
  logic                                                  skid_valid;
  alf_grp_t                                              skid;
  alf_grp_t                                              hold_next;
  logic                                                  hold_free;
  logic                                                  grp_fire;
  logic                                                  hold_valid;
  alf_grp_t                                              hold;
  logic     [        M_W-1:0]                            hold_windows;
  logic     [        ROW_W:0]                            hold_steps;
  logic                                                  hold_take;

  // Write stage
  logic                                                  write_valid;
  logic                                                  write_sel;
  logic     [  NUM_LANES-1:0]                            write_enable;
  logic     [  NUM_LANES-1:0][    ROW_W-1:0]             write_addr;
  logic     [     LANE_W-1:0]                            write_rotation;
  row_t                                                  write_source;

  // Fill control
  logic                                                  fill_open;
  logic                                                  first_item;
  logic     [    GSTEP_W-1:0]                            chunk;
  logic                                                  group_done;
  logic                                                  window_done;
  logic                                                  block_done;
  logic     [     LANE_W-1:0]                            chunk_base;
  row_t                                                  group_row;
  row_t                                                  write_row;
  logic                                                  write_fire;
  logic     [  NUM_LANES-1:0]                            chunk_enable;
  logic     [  NUM_LANES-1:0][    ROW_W-1:0]             chunk_addr;

  // Copy control
  logic                                                  copy_active;
  logic     [        ROW_W:0]                            copy_row;
  logic                                                  read_pending;
  logic                                                  read_again;
  logic     [      ROW_W-1:0]                            read_row;
  logic                                                  stage_valid;
  logic     [      ROW_W-1:0]                            stage_row;
  row_t                                                  stage_data;
  logic                                                  advance;
  logic                                                  issue_read;
  logic                                                  out_fire;
  logic                                                  block_sent;
  logic     [        M_W-1:0]                            copy_windows;
  logic     [        ROW_W:0]                            copy_steps;
  alf_job_t                                              copy_job;
  row_t                                                  permuted;

  // Output queue
  row_t                                                  out_data       [  OUT_DEPTH];
  logic     [  OUT_DEPTH-1:0][    ROW_W-1:0]             out_row;
  logic     [  OUT_DEPTH-1:0]                            out_sop;
  logic     [  OUT_DEPTH-1:0]                            out_eop;
  logic     [            1:0]                            out_count;
  logic     [            1:0]                            out_next;
  logic                                                  out_valid;
  logic                                                  out_full;
  logic                                                  out_push;
  logic                                                  out_write;
  logic                                                  out_read;
  logic     [  NUM_LANES-1:0]                            lane_read;

  // Drive the group ready from flops only and park a group that arrives while the hold is busy.
  // The ready otherwise runs through the fill arithmetic into the HARQ combiner's pointers.
  assign grp_ready = input_enabled && !skid_valid;
  assign grp_fire  = grp_valid && grp_ready;
  assign hold_free = !hold_valid || hold_take;
  assign hold_next = skid_valid ? skid : grp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_enabled <= 1'b0;
      skid_valid <= 1'b0;
      hold_valid <= 1'b0;
    end else begin
      input_enabled <= 1'b1;
      if (hold_free) begin
        skid_valid <= 1'b0;
        hold_valid <= skid_valid || grp_fire;
      end else if (grp_fire) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grp_fire && !hold_free) skid <= grp;
    if (hold_free && (skid_valid || grp_fire)) begin
      hold <= hold_next;
      hold_windows <= M_W'(hold_next.job.windows);
      hold_steps <= (ROW_W + 1)'(hold_next.job.win_steps);
    end
  end

  // Take groups while the fill buffer is not holding a finished block
  assign fill_open  = (full_count < 2'd2);
  assign first_item = !fill_started;

  // Write at most one window and at most L steps per cycle
  always_comb begin
    logic [GSTEP_W-1:0] left_group;
    logic [ROW_W:0] left_window;
    left_group = GSTEP_W'(STEPS_PER_GROUP) - group_step;
    left_window = hold_steps - fill_step;
    chunk = left_group;
    if ((ROW_W + 1)'(chunk) > left_window) chunk = GSTEP_W'(left_window);
    if (32'(chunk) > NUM_LANES) chunk = GSTEP_W'(NUM_LANES);
    group_done  = (group_step + chunk == GSTEP_W'(STEPS_PER_GROUP));
    window_done = ((ROW_W + 1)'(chunk) == left_window);
    block_done  = window_done && (fill_window == hold_windows - M_W'(1));
    chunk_base  = LANE_W'(32'(fill_window) + 32'(fill_step));
  end

  // Gather the steps of this chunk, lane j taking step group_step + j
  always_comb begin
    for (int j = 0; j < NUM_LANES; j++) begin
      int step;
      step = (32'(group_step) + j) % STEPS_PER_GROUP;
      group_row[j] = {hold.pos[2*step+1], hold.pos[2*step]};
    end
  end

  // Enable and address the banks of this chunk
  always_comb begin
    for (int j = 0; j < NUM_LANES; j++) begin
      logic [LANE_W-1:0] offset;
      offset = LANE_W'(32'(j) - 32'(chunk_base));
      chunk_enable[j] = (32'(offset) < 32'(chunk));
      chunk_addr[j] = ROW_W'(32'(fill_step) + 32'(offset));
    end
  end

  // A failed end mark is taken at once, so it never waits for a staging buffer
  assign write_fire = hold_valid && fill_open && !hold.end_mark;
  assign hold_take = hold_valid &&
      ((hold.end_mark && hold.fail) || (fill_open && (hold.end_mark || group_done)));

  // Register the chunk and write it in the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid  <= 1'b0;
      write_sel    <= 1'b0;
      write_enable <= '0;
    end else begin
      write_valid <= write_fire;
      if (write_fire) begin
        write_sel    <= fill_sel;
        write_enable <= chunk_enable;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      write_addr     <= chunk_addr;
      write_rotation <= LANE_W'(NUM_LANES - 32'(chunk_base));
      write_source   <= group_row;
    end
  end

  // Rotate the chunk onto its banks; lanes outside the chunk are not enabled
  assign write_row  = rotate_down(write_source, write_rotation);

  // Read a stalled row again every cycle, because a RAM macro holds its read data for one cycle
  // only
  assign read_again = read_pending && !advance;

  // Bank ports of both buffers
  always_comb begin
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      for (int j = 0; j < NUM_LANES; j++) begin
        if (write_valid && write_sel == 1'(b)) begin
          bank_en[b][j] = write_enable[j];
          bank_we[b][j] = 1'b1;
          bank_addr[b][j] = write_addr[j];
          bank_wdata[b][j] = write_row[j];
        end else begin
          bank_en[b][j] = (issue_read || read_again) && copy_sel == 1'(b);
          bank_we[b][j] = 1'b0;
          bank_addr[b][j] = read_again ? read_row : ROW_W'(copy_row);
          bank_wdata[b][j] = '0;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buffer
    for (genvar j = 0; j < NUM_LANES; j++) begin : g_bank
      alf_ram_sp #(
          .WIDTH(STEP_W),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en[b][j]),
          .we   (bank_we[b][j]),
          .addr (bank_addr[b][j]),
          .wdata(bank_wdata[b][j]),
          .rdata(bank_rdata[b][j])
      );
    end

    assign map_start[b] = write_fire && first_item && fill_sel == 1'(b);

    alf_loader_map #(
        .NUM_LANES(NUM_LANES),
        .P_WIDTH  (P_W)
    ) u_map (
        .clk    (clk),
        .rst_n  (rst_n),
        .start  (map_start[b]),
        .p      (hold.job.p),
        .windows(hold_windows),
        .done   (map_done[b]),
        .source (map_source[b])
    );
  end

  // Fill state and the buffer ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_sel <= 1'b0;
      copy_sel <= 1'b0;
      full_count <= '0;
      fill_started <= 1'b0;
      fill_window <= '0;
      fill_step <= '0;
      group_step <= '0;
    end else begin
      if (write_fire) fill_started <= 1'b1;
      if (write_fire) begin
        group_step <= group_done ? '0 : group_step + chunk;
        if (window_done) begin
          fill_step   <= '0;
          fill_window <= fill_window + M_W'(1);
        end else begin
          fill_step <= fill_step + (ROW_W + 1)'(chunk);
        end
      end
      if (hold_take && hold.end_mark) begin
        fill_started <= 1'b0;
        fill_window <= '0;
        fill_step <= '0;
        group_step <= '0;
        if (!hold.fail) fill_sel <= !fill_sel;
      end
      full_count <= full_count + 2'(hold_take && hold.end_mark && !hold.fail) -
                    2'(out_fire && ld_eop);
      if (out_fire && ld_eop) copy_sel <= !copy_sel;
    end
  end

  // Keep the job of each block
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      if (hold_valid && fill_open && fill_sel == 1'(b)) buffer_job[b] <= hold.job;
    end
  end

  // Copy rows: read, rotate, then move p2 to its lanes
  logic [NUM_ENGINES-1:0] target_engine;
  logic target_ready;

  // Select the job with a register of its own, because copy_sel also drives the banks, the maps and
  // the read data, and its buffer chain delayed the job multiplexer
  assign block_sent = out_fire && ld_eop;

  alf_loader_sel_copy u_job_sel (
      .clk   (clk),
      .rst_n (rst_n),
      .toggle(block_sent),
      .sel   (job_sel)
  );

  assign copy_job = buffer_job[job_sel];
  assign copy_windows = M_W'(copy_job.windows);
  assign copy_steps = (ROW_W + 1)'(copy_job.win_steps);
  assign copy_active = (full_count != '0) && map_done[copy_sel];
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) target_engine[e] = (copy_job.engine == 2'(e));
  end
  assign target_ready = |(ld_ready & target_engine);
  assign out_fire = out_valid && target_ready;

  // Advance the read pipeline while the output queue has room, so ld_ready only moves the queue
  // pointers and never reaches the wide stage enables or the bank ports
  assign advance = !out_full;
  assign issue_read = advance && copy_active && (copy_row < copy_steps);

  always_comb begin
    for (int j = 0; j < NUM_LANES; j++) begin
      if (32'(j) < 32'(copy_windows)) begin
        permuted[j] = stage_data[j];
        permuted[j][STEP_W-1-:CH_W] = stage_data[map_source[copy_sel][j]][STEP_W-1-:CH_W];
        permuted[j][POS_W-1-:CH_W] = stage_data[map_source[copy_sel][j]][POS_W-1-:CH_W];
      end else begin
        permuted[j] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_row <= '0;
      read_pending <= 1'b0;
      read_row <= '0;
      stage_valid <= 1'b0;
    end else begin
      if (out_fire && ld_eop) copy_row <= '0;
      else if (issue_read) copy_row <= copy_row + (ROW_W + 1)'(1);
      if (advance) begin
        read_pending <= issue_read;
        read_row <= ROW_W'(copy_row);
        stage_valid <= read_pending;
        stage_row <= read_row;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && read_pending) stage_data <= rotate_down(bank_rdata[copy_sel], LANE_W'(read_row));
  end

  // Queue the permuted rows
  assign out_push = advance && stage_valid;
  assign out_next = out_count + 2'(out_push) - 2'(out_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
      out_valid <= 1'b0;
      out_full  <= 1'b0;
      out_write <= 1'b0;
      out_read  <= 1'b0;
      lane_read <= '0;
      out_row   <= '0;
      out_sop   <= '0;
      out_eop   <= '0;
    end else begin
      out_count <= out_next;
      out_valid <= (out_next != '0);
      out_full  <= (out_next == 2'(OUT_DEPTH));
      if (out_push) begin
        out_write <= !out_write;
        out_row[out_write] <= stage_row;
        out_sop[out_write] <= (stage_row == '0);
        out_eop[out_write] <= ((ROW_W + 1)'(stage_row) == copy_steps - (ROW_W + 1)'(1));
      end
      if (out_fire) begin
        out_read  <= !out_read;
        lane_read <= ~lane_read;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) out_data[out_write] <= permuted;
  end

  // Select the head of the queue, with one pointer copy per lane to keep the select fanout low
  always_comb begin
    for (int j = 0; j < NUM_LANES; j++) begin
      ld_data[j*STEP_W+:STEP_W] = out_data[lane_read[j]][j];
    end
  end

  assign ld_row   = out_row[out_read];
  assign ld_sop   = out_sop[out_read];
  assign ld_eop   = out_eop[out_read];
  assign ld_job   = copy_job;
  assign ld_valid = out_valid ? target_engine : '0;

`ifndef SYNTHESIS
  a_grp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid && !grp_ready |=> grp_valid && $stable(
      grp
  ));
  a_ld_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !target_ready |=> out_valid && $stable(
      ld_data
  ) && $stable(
      ld_row
  ));
  a_engine_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> 32'(copy_job.engine) < NUM_ENGINES);
  a_full_count :
  assert property (@(posedge clk) disable iff (!rst_n) full_count <= 2'd2);
  a_block_fits :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !(block_done && !group_done));
  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && !hold_take |=> hold_valid && $stable(
      hold
  ));
  a_hold_open :
  assert property (@(posedge clk) disable iff (!rst_n) input_enabled && !skid_valid |-> grp_ready);
  a_skid_behind_hold :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> hold_valid);
  a_skid_stable :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid && !hold_free |=> skid_valid && $stable(
      skid
  ));
  a_write_follows_fire :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |=> write_valid && write_enable != '0);
  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !write_fire |=> !write_valid);
  a_write_not_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid |-> write_sel != copy_sel || full_count == '0);
  a_write_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid && issue_read |-> write_sel != copy_sel);
  a_read_again_apart :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid && read_again |-> write_sel != copy_sel);
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_count <= 2'(OUT_DEPTH) && out_valid == (out_count != '0) &&
                   out_full == (out_count == 2'(OUT_DEPTH)));
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_full |-> !out_push);
  a_lane_read_copies :
  assert property (@(posedge clk) disable iff (!rst_n) lane_read == {NUM_LANES{out_read}});
  a_job_sel_copy :
  assert property (@(posedge clk) disable iff (!rst_n) job_sel == copy_sel);
  a_eop_all_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire && ld_eop |-> copy_row == copy_steps && !read_pending && !stage_valid);
  a_job_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_fire |-> hold_windows != '0 && 32'(hold_windows) <= NUM_LANES &&
                   32'(hold_steps) <= DEPTH &&
                   2 * 32'(hold_windows) * 32'(hold_steps) == 32'(hold.job.k));
  a_lanes_pow2 :
  assert property (@(posedge clk) (NUM_LANES & (NUM_LANES - 1)) == 0);
`endif

endmodule
