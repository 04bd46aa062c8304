// Register file and AXI4-Lite slave

module alf_host_regs
  import alf_pkg::*;
#(
    parameter alf_cfg_t CFG = ALF_CFG_SHIP
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output alf_queue_cfg_t                             qcfg           [NUM_QUEUES],
    input  alf_queue_sts_t                             qsts           [NUM_QUEUES],
    output alf_pset_t                                  psets          [ NUM_PSETS],
    output logic           [          15:0]            lead_time,
    output logic           [          23:0]            input_timeout,
    output logic           [           7:0]            epoch,
    input  logic                                       cpl_event_valid,
    input  alf_cpl_event_t                             cpl_event,
    input  logic                                       llr_drop_event,
    input  logic                                       bit_drop_event,
    output logic                                       irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Global register words
  localparam logic [AXIL_ADDR_W-1:2] G_ID = 14'h000;
  localparam logic [AXIL_ADDR_W-1:2] G_CONFIG = 14'h001;
  localparam logic [AXIL_ADDR_W-1:2] G_IRQ_STATUS = 14'h004;
  localparam logic [AXIL_ADDR_W-1:2] G_IRQ_ENABLE = 14'h005;
  localparam logic [AXIL_ADDR_W-1:2] G_LEAD_TIME = 14'h006;
  localparam logic [AXIL_ADDR_W-1:2] G_INPUT_TIMEOUT = 14'h007;
  localparam logic [AXIL_ADDR_W-1:2] G_EPOCH = 14'h008;

  // Queue register words, at 0x100 + 0x40*q
  localparam logic [7:0] QUEUE_PAGE = 8'h01;
  localparam logic [5:2] Q_DQ_BASE_LO = 4'h0;
  localparam logic [5:2] Q_DQ_BASE_HI = 4'h1;
  localparam logic [5:2] Q_DQ_SIZE = 4'h2;
  localparam logic [5:2] Q_DQ_PROD = 4'h3;
  localparam logic [5:2] Q_DQ_CONS = 4'h4;
  localparam logic [5:2] Q_CQ_BASE_LO = 4'h5;
  localparam logic [5:2] Q_CQ_BASE_HI = 4'h6;
  localparam logic [5:2] Q_CQ_SIZE = 4'h7;
  localparam logic [5:2] Q_CQ_PROD = 4'h8;
  localparam logic [5:2] Q_CQ_CONS = 4'h9;
  localparam logic [5:2] Q_CTRL = 4'hA;
  localparam logic [5:2] Q_STATUS = 4'hB;

  // Parameter sets, at 0x1000 + 0x80*n
  localparam logic [4:0] PSET_PAGE = 5'b00010;

  localparam int IRQ_W = 12;
  localparam logic [IRQ_W-1:0] IRQ_MASK = 12'hF0F;
  localparam int CPL_LSB = 0;
  localparam int ERR_LSB = 8;
  localparam int BASE_LSB = 6;

  typedef struct packed {
    logic                  enable;
    logic [31:BASE_LSB]    dq_base_lo;
    logic [31:0]           dq_base_hi;
    logic [3:0]            dq_log2;
    logic [RING_IDX_W-1:0] dq_prod;
    logic [31:BASE_LSB]    cq_base_lo;
    logic [31:0]           cq_base_hi;
    logic [3:0]            cq_log2;
    logic [RING_IDX_W-1:0] cq_cons;
  } queue_regs_t;

  logic ports_on;

  // Hold every ready low until reset has been released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ports_on <= 1'b0;
    else ports_on <= 1'b1;
  end

  // Protection attributes are not checked
  logic prot_unused;
  assign prot_unused = ^{s_axil_awprot, s_axil_arprot};

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------

  logic                   aw_held;
  logic [AXIL_ADDR_W-1:2] aw_word;
  logic                   w_held;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [            3:0] w_strb;
  logic                   write_fire;

  assign s_axil_awready = ports_on && !aw_held && !s_axil_bvalid;
  assign s_axil_wready = ports_on && !w_held && !s_axil_bvalid;
  assign write_fire = aw_held && w_held && !s_axil_bvalid;

  logic write_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_word <= '0;
      w_held <= 1'b0;
      w_data <= '0;
      w_strb <= '0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
        aw_word <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
        w_data <= s_axil_wdata;
        w_strb <= s_axil_wstrb;
      end
      if (write_fire) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        s_axil_bvalid <= 1'b1;
        s_axil_bresp <= write_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  logic                   aw_queue;
  logic                   aw_pset;
  logic                   aw_global;
  logic                   ar_queue;
  logic                   ar_pset;
  logic [AXIL_ADDR_W-1:2] ar_word;

  assign aw_queue = (aw_word[AXIL_ADDR_W-1:8] == QUEUE_PAGE);
  assign aw_pset = (aw_word[AXIL_ADDR_W-1:11] == PSET_PAGE);
  assign aw_global = (aw_word == G_ID) || (aw_word == G_CONFIG) ||
      (aw_word >= G_IRQ_STATUS && aw_word <= G_EPOCH);
  assign ar_queue = (ar_word[AXIL_ADDR_W-1:8] == QUEUE_PAGE);
  assign ar_pset = (ar_word[AXIL_ADDR_W-1:11] == PSET_PAGE);

  function automatic logic [AXIL_DATA_W-1:0] merge(logic [AXIL_DATA_W-1:0] old_value,
                                                   logic [AXIL_DATA_W-1:0] data, logic [3:0] strb);
    logic [AXIL_DATA_W-1:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  function automatic logic [3:0] clamp_size(logic [3:0] value);
    if (value < 4'(RING_LOG2_MIN)) return 4'(RING_LOG2_MIN);
    if (value > 4'(RING_LOG2_MAX)) return 4'(RING_LOG2_MAX);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Global and queue registers
  // ---------------------------------------------------------------------------

  logic        [      IRQ_W-1:0] irq_status;
  logic        [      IRQ_W-1:0] irq_enable;
  logic        [      IRQ_W-1:0] irq_set;
  logic        [      IRQ_W-1:0] irq_clear;
  queue_regs_t                   queues         [NUM_QUEUES];
  logic        [           23:0] timeout_merged;
  logic                          pset_write_hit;
  logic        [  NUM_PSETS-1:0] pset_read_hit;
  logic        [AXIL_DATA_W-1:0] pset_read_data [ NUM_PSETS];
  logic                          ar_held;
  logic                          stats_write_hit;
  logic                          stats_read_hit;
  logic        [AXIL_DATA_W-1:0] stats_read_data;

  assign write_hit = aw_global || aw_queue || stats_write_hit || (aw_pset && pset_write_hit);

  // Completion events set the interrupt status
  always_comb begin
    irq_set = '0;
    if (cpl_event_valid) begin
      irq_set[CPL_LSB+int'(cpl_event.qid)] = 1'b1;
      if (cpl_event.status >= 8'(ST_DESC_INVALID)) irq_set[ERR_LSB+int'(cpl_event.qid)] = 1'b1;
    end
  end

  assign irq_clear = (write_fire && aw_word == G_IRQ_STATUS) ? (IRQ_W'(merge(
      '0, w_data, w_strb
  )) & IRQ_MASK) : '0;
  assign timeout_merged = 24'(merge(32'(input_timeout), w_data, w_strb));

  // Clip counts and the operation go to the statistics only
  logic event_unused;
  assign event_unused = ^{cpl_event.clip_count, cpl_event.encode};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      lead_time <= LEAD_TIME_RESET;
      input_timeout <= INPUT_TIMEOUT_RESET;
      epoch <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (write_fire) begin
        case (aw_word)
          G_IRQ_ENABLE: irq_enable <= IRQ_W'(merge(32'(irq_enable), w_data, w_strb)) & IRQ_MASK;
          G_LEAD_TIME: lead_time <= merge(32'(lead_time), w_data, w_strb) [15:0];
          G_INPUT_TIMEOUT: begin
            if (timeout_merged != '0) input_timeout <= timeout_merged;
          end
          G_EPOCH: epoch <= merge(32'(epoch), w_data, w_strb) [7:0];
          default: ;
        endcase
      end
    end
  end

  assign irq = (irq_status & irq_enable) != '0;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic       hit;
    logic [5:2] word;

    assign hit  = write_fire && aw_queue && (aw_word[7:6] == 2'(q));
    assign word = aw_word[5:2];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queues[q] <= '{
            enable: 1'b0,
            dq_base_lo: '0,
            dq_base_hi: '0,
            dq_log2: 4'(RING_LOG2_MIN),
            dq_prod: '0,
            cq_base_lo: '0,
            cq_base_hi: '0,
            cq_log2: 4'(RING_LOG2_MIN),
            cq_cons: '0
        };
      end else if (hit) begin
        case (word)
          Q_DQ_BASE_LO:
          queues[q].dq_base_lo <= merge({queues[q].dq_base_lo, 6'b0}, w_data, w_strb) [31:BASE_LSB];
          Q_DQ_BASE_HI: queues[q].dq_base_hi <= merge(queues[q].dq_base_hi, w_data, w_strb);
          Q_DQ_SIZE:
          queues[q].dq_log2 <= clamp_size(merge(32'(queues[q].dq_log2), w_data, w_strb) [3:0]);
          Q_DQ_PROD: queues[q].dq_prod <= merge(32'(queues[q].dq_prod), w_data, w_strb) [15:0];
          Q_CQ_BASE_LO:
          queues[q].cq_base_lo <= merge({queues[q].cq_base_lo, 6'b0}, w_data, w_strb) [31:BASE_LSB];
          Q_CQ_BASE_HI: queues[q].cq_base_hi <= merge(queues[q].cq_base_hi, w_data, w_strb);
          Q_CQ_SIZE:
          queues[q].cq_log2 <= clamp_size(merge(32'(queues[q].cq_log2), w_data, w_strb) [3:0]);
          Q_CQ_CONS: queues[q].cq_cons <= merge(32'(queues[q].cq_cons), w_data, w_strb) [15:0];
          Q_CTRL: queues[q].enable <= w_strb[0] ? w_data[0] : queues[q].enable;
          default: ;
        endcase
      end
    end

    assign qcfg[q] = '{
            enable: queues[q].enable,
            dq_base: {queues[q].dq_base_hi, queues[q].dq_base_lo, 6'b0},
            dq_log2: queues[q].dq_log2,
            dq_prod: queues[q].dq_prod,
            cq_base: {queues[q].cq_base_hi, queues[q].cq_base_lo, 6'b0},
            cq_log2: queues[q].cq_log2,
            cq_cons: queues[q].cq_cons
        };
  end

  // ---------------------------------------------------------------------------
  // Parameter sets
  // ---------------------------------------------------------------------------

  logic [NUM_PSETS-1:0] pset_write_en;

  for (genvar n = 0; n < NUM_PSETS; n++) begin : g_pset
    assign pset_write_en[n] = write_fire && aw_pset && (aw_word[10:7] == 4'(n)) && pset_write_hit;

    alf_host_pset u_pset (
        .clk       (clk),
        .rst_n     (rst_n),
        .write_en  (pset_write_en[n]),
        .write_word(aw_word[6:2]),
        .write_data(w_data),
        .write_strb(w_strb),
        .read_word (ar_word[6:2]),
        .read_data (pset_read_data[n]),
        .read_hit  (pset_read_hit[n]),
        .pset      (psets[n])
    );
  end

  // Offsets 0x1C to 0x3C of a set are unmapped
  assign pset_write_hit = (aw_word[6:2] <= 5'h06) || (aw_word[6:2] >= 5'h10);

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------

  alf_stats u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .cpl_event_valid(cpl_event_valid),
      .cpl_event      (cpl_event),
      .llr_drop_event (llr_drop_event),
      .bit_drop_event (bit_drop_event),
      .write_en       (write_fire),
      .write_word     (aw_word),
      .read_en        (ar_held),
      .read_word      (ar_word),
      .write_hit      (stats_write_hit),
      .read_hit       (stats_read_hit),
      .read_data      (stats_read_data)
  );

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------

  logic [AXIL_DATA_W-1:0] read_value;
  logic                   read_hit;

  assign s_axil_arready = ports_on && !ar_held && !s_axil_rvalid;

  // Register read view
  always_comb begin
    read_value = '0;
    read_hit   = 1'b1;
    if (ar_pset) begin
      read_value = pset_read_data[ar_word[10:7]];
      read_hit   = pset_read_hit[ar_word[10:7]];
    end else if (ar_queue) begin
      case (ar_word[5:2])
        Q_DQ_BASE_LO: read_value = {queues[ar_word[7:6]].dq_base_lo, 6'b0};
        Q_DQ_BASE_HI: read_value = queues[ar_word[7:6]].dq_base_hi;
        Q_DQ_SIZE: read_value = 32'(queues[ar_word[7:6]].dq_log2);
        Q_DQ_PROD: read_value = 32'(queues[ar_word[7:6]].dq_prod);
        Q_DQ_CONS: read_value = 32'(qsts[ar_word[7:6]].dq_cons);
        Q_CQ_BASE_LO: read_value = {queues[ar_word[7:6]].cq_base_lo, 6'b0};
        Q_CQ_BASE_HI: read_value = queues[ar_word[7:6]].cq_base_hi;
        Q_CQ_SIZE: read_value = 32'(queues[ar_word[7:6]].cq_log2);
        Q_CQ_PROD: read_value = 32'(qsts[ar_word[7:6]].cq_prod);
        Q_CQ_CONS: read_value = 32'(queues[ar_word[7:6]].cq_cons);
        Q_CTRL: read_value = 32'(queues[ar_word[7:6]].enable);
        Q_STATUS: read_value = 32'(qsts[ar_word[7:6]].busy);
        default: read_value = '0;
      endcase
    end else begin
      case (ar_word)
        G_ID: read_value = ALF_ID_VALUE;
        G_CONFIG: read_value = {16'(CFG.k_max), 8'(CFG.num_lanes), 8'(CFG.num_engines)};
        G_IRQ_STATUS: read_value = 32'(irq_status);
        G_IRQ_ENABLE: read_value = 32'(irq_enable);
        G_LEAD_TIME: read_value = 32'(lead_time);
        G_INPUT_TIMEOUT: read_value = 32'(input_timeout);
        G_EPOCH: read_value = 32'(epoch);
        default: begin
          read_value = stats_read_data;
          read_hit   = stats_read_hit;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      ar_word <= '0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= '0;
      s_axil_rresp <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
        ar_word <= s_axil_araddr[AXIL_ADDR_W-1:2];
      end
      if (ar_held) begin
        ar_held <= 1'b0;
        s_axil_rvalid <= 1'b1;
        s_axil_rdata <= read_hit ? read_value : '0;
        s_axil_rresp <= read_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  // Byte offsets within a word are not decoded
  logic addr_unused;
  assign addr_unused = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};

`ifndef SYNTHESIS
  a_aw_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n) aw_held && !write_fire |=> aw_held);
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid &&
                   $stable(
      {s_axil_rdata, s_axil_rresp}
  ));
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);
  a_hw_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_set & IRQ_MASK) != '0 |=>
                   (irq_status & $past(
      irq_set
  )) == $past(
      irq_set
  ));
  a_timeout_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) input_timeout != '0);
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    a_sizes_clamped :
    assert property (@(posedge clk) disable iff (!rst_n)
                     qcfg[q].dq_log2 >= 4'(RING_LOG2_MIN) && qcfg[q].dq_log2 <= 4'(RING_LOG2_MAX) &&
                     qcfg[q].cq_log2 >= 4'(RING_LOG2_MIN) && qcfg[q].cq_log2 <= 4'(RING_LOG2_MAX));
    a_base_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
                     qcfg[q].dq_base[5:0] == '0 && qcfg[q].cq_base[5:0] == '0);
  end

  // Judge the ports in reset only after the flops have seen a reset event. Before the first
  // fall of rst_n or the first clock edge in reset they hold the simulator's initial values,
  // which the level-sensitive reset of the silicon never shows.
  logic reset_applied;
  initial reset_applied = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_applied <= 1'b1;
  end

  a_reset_quiet :
  assert property (@(posedge clk)
                   !rst_n && reset_applied |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
`endif

endmodule
