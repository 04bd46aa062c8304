// Engine controller stand-in for engine timing

module alf_engine_ctrl
  import alf_pkg::*;
  import alf_engine_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP,
    localparam int NUM_LANES = int'(CFG.num_lanes),
    localparam int WIN_W = $clog2(NUM_LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Loader rows
    input  logic               ld_valid,
    output logic               ld_ready,
    input  logic               ld_sop,
    input  logic               ld_eop,
    input  alf_job_t           ld_job,
    output logic               ld_we,
    output logic               ld_slot,
    output logic     [K_W-1:0] ld_quads,

    // Address generator set-up, one per channel buffer
    output logic     [1:0] setup_start,
    output alf_job_t [1:0] slot_job,
    input  logic     [1:0] setup_done,

    // Address generator of the decoding buffer
    input  logic [WIN_W-1:0] agen_p_mod_m,
    input  logic             agen_collision,
    output logic             agen_hi_start,
    output logic             agen_hi_d2,
    output logic             agen_adv,

    // Block parameters and step control
    output logic                      act_slot,
    output logic      [    WIN_W-1:0] blk_windows,
    output logic      [      K_W-1:0] blk_steps,
    output logic      [      K_W-1:0] blk_quads,
    output logic      [          3:0] blk_ext_scale,
    output logic                      blk_duo,
    output logic                      blk_hd_buf,
    output eng_step_t [CTL_DEPTH-1:0] ctl,

    // Window boundaries
    output logic             capture,
    output logic             capture_d2,
    output logic [WIN_W-1:0] capture_shift,

    // Hard decisions and the early-termination check
    output logic               diff_clear,
    input  logic               stable,
    output logic               chk_cfg_load,
    output logic [CRC_MAX-1:0] chk_poly,
    output logic [        4:0] chk_len,
    output logic               chk_req,
    output logic [    K_W-1:0] chk_beats,
    input  logic               chk_busy,
    input  logic               chk_pass,

    // Finished blocks
    output logic     rec_valid,
    output eng_rec_t rec,
    input  logic     rec_space,
    input  logic     hd_release,
    input  logic     hd_release_buf,

    // Scheduler status
    output logic              eng_start,
    output logic              eng_done,
    output logic [TIME_W+3:0] eng_remaining
);

  localparam int IN_W = $bits(
      {
        ld_valid,
        ld_sop,
        ld_eop,
        ld_job,
        setup_done,
        agen_p_mod_m,
        agen_collision,
        stable,
        chk_busy,
        chk_pass,
        rec_space,
        hd_release,
        hd_release_buf
      }
  );
  localparam int OUT_W = $bits(
      {
        ld_ready,
        ld_we,
        ld_slot,
        ld_quads,
        setup_start,
        slot_job,
        agen_hi_start,
        agen_hi_d2,
        agen_adv,
        act_slot,
        blk_windows,
        blk_steps,
        blk_quads,
        blk_ext_scale,
        blk_duo,
        blk_hd_buf,
        ctl,
        capture,
        capture_d2,
        capture_shift,
        diff_clear,
        chk_cfg_load,
        chk_poly,
        chk_len,
        chk_req,
        chk_beats,
        rec_valid,
        rec,
        eng_start,
        eng_done,
        eng_remaining
      }
  );

  logic [OUT_W-1:0] out_q;

  // Register every input and drive every output from a register
  alf_box_core #(
      .IN_W (IN_W),
      .OUT_W(OUT_W)
  ) u_core (
      .clk(clk),
      .in_bits({
        ld_valid,
        ld_sop,
        ld_eop,
        ld_job,
        setup_done,
        agen_p_mod_m,
        agen_collision,
        stable,
        chk_busy,
        chk_pass,
        rec_space,
        hd_release,
        hd_release_buf
      }),
      .out_bits(out_q)
  );

  assign {
    ld_ready,
    ld_we,
    ld_slot,
    ld_quads,
    setup_start,
    slot_job,
    agen_hi_start,
    agen_hi_d2,
    agen_adv,
    act_slot,
    blk_windows,
    blk_steps,
    blk_quads,
    blk_ext_scale,
    blk_duo,
    blk_hd_buf,
    ctl,
    capture,
    capture_d2,
    capture_shift,
    diff_clear,
    chk_cfg_load,
    chk_poly,
    chk_len,
    chk_req,
    chk_beats,
    rec_valid,
    rec,
    eng_start,
    eng_done,
    eng_remaining
  } = out_q;

endmodule
