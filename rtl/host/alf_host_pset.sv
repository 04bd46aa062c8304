// Registers of one parameter set

module alf_host_pset
  import alf_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        write_en,
    input  logic      [            6:2] write_word,
    input  logic      [AXIL_DATA_W-1:0] write_data,
    input  logic      [            3:0] write_strb,
    input  logic      [            6:2] read_word,
    output logic      [AXIL_DATA_W-1:0] read_data,
    output logic                        read_hit,
    output alf_pset_t                   pset
);

  localparam logic [6:2] W_CTRL = 5'h00;
  localparam logic [6:2] W_P = 5'h01;
  localparam logic [6:2] W_S0 = 5'h02;
  localparam logic [6:2] W_S3 = 5'h05;
  localparam logic [6:2] W_CRC = 5'h06;
  localparam logic [6:2] W_RATES = 5'h10;

  logic                                    valid;
  logic [     CODE_W-1:0]                  code;
  logic [            3:0]                  ext_scale;
  logic [            4:0]                  crc_len;
  logic [        P_W-1:0]                  p_value;
  logic [            3:0][        P_W-1:0] s_value;
  logic [    CRC_MAX-1:0]                  crc_poly;
  logic [  NUM_RATES-1:0][AXIL_DATA_W-1:0] masks;
  logic [  NUM_RATES-1:0][            4:0] periods;
  logic [  NUM_RATES-1:0][            1:0] rep_codes;
  logic [AXIL_DATA_W-1:0]                  merged;

  // Merge the written bytes into the current value
  function automatic logic [AXIL_DATA_W-1:0] merge(logic [AXIL_DATA_W-1:0] old_value,
                                                   logic [AXIL_DATA_W-1:0] data, logic [3:0] strb);
    logic [AXIL_DATA_W-1:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    return result;
  endfunction

  // Read view of every register
  always_comb begin
    read_data = '0;
    read_hit  = 1'b1;
    if (read_word >= W_RATES) begin
      if (read_word[2]) read_data[9:0] = {rep_codes[read_word[5:3]], 3'b000, periods[read_word[5:3]]};
      else read_data = masks[read_word[5:3]];
    end else begin
      case (read_word)
        W_CTRL: read_data[12:0] = {crc_len, ext_scale, 1'b0, code, valid};
        W_P: read_data[P_W-1:0] = p_value;
        W_CRC: read_data[CRC_MAX-1:0] = crc_poly;
        default: begin
          if (read_word >= W_S0 && read_word <= W_S3)
            read_data[P_W-1:0] = s_value[read_word[3:2]-2'd2];
          else read_hit = 1'b0;
        end
      endcase
    end
  end

  always_comb begin
    merged = '0;
    if (write_word >= W_RATES) begin
      if (write_word[2])
        merged = merge(32'({rep_codes[write_word[5:3]], 3'b000, periods[write_word[5:3]]}), write_data,
                       write_strb);
      else merged = merge(masks[write_word[5:3]], write_data, write_strb);
    end else begin
      case (write_word)
        W_CTRL: merged = merge(32'({crc_len, ext_scale, 1'b0, code, valid}), write_data, write_strb);
        W_P: merged = merge(32'(p_value), write_data, write_strb);
        W_CRC: merged = merge(32'(crc_poly), write_data, write_strb);
        default: merged = merge(32'(s_value[write_word[3:2]-2'd2]), write_data, write_strb);
      endcase
    end
  end

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= 1'b0;
      code <= CODE_BINARY;
      ext_scale <= '0;
      crc_len <= '0;
      p_value <= '0;
      s_value <= '0;
      crc_poly <= '0;
      masks <= '0;
      periods <= '0;
      rep_codes <= '0;
    end else if (write_en) begin
      if (write_word >= W_RATES) begin
        if (write_word[2]) begin
          periods[write_word[5:3]]   <= merged[4:0];
          rep_codes[write_word[5:3]] <= merged[9:8];
        end
        else masks[write_word[5:3]] <= merged;
      end else begin
        case (write_word)
          W_CTRL: begin
            valid <= merged[0];
            code <= merged[2:1];
            ext_scale <= merged[7:4];
            crc_len <= merged[12:8];
          end
          W_P:   p_value <= merged[P_W-1:0];
          W_CRC: crc_poly <= merged[CRC_MAX-1:0];
          default: begin
            if (write_word >= W_S0 && write_word <= W_S3)
              s_value[write_word[3:2]-2'd2] <= merged[P_W-1:0];
          end
        endcase
      end
    end
  end

  // Set as seen by the checker
  always_comb begin
    pset.valid = valid;
    pset.code = code;
    pset.ext_scale = ext_scale;
    pset.crc_len = crc_len;
    pset.crc_poly = crc_poly;
    pset.p = p_value;
    pset.s = s_value;
    for (int r = 0; r < NUM_RATES; r++) begin
      pset.rates[r] = {rep_codes[r], masks[r][15:0], masks[r][31:16], periods[r]};
    end
  end

`ifndef SYNTHESIS
  a_write_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_en |-> write_word >= W_RATES || write_word <= W_CRC);
`endif

endmodule
