// Job description and expectation

typedef enum int {
  FAULT_NONE,
  FAULT_DELAY,
  FAULT_STALL,
  FAULT_SKIP,
  FAULT_SHORT,
  FAULT_LONG,
  FAULT_MISLABEL,
  FAULT_BAD_CHECK,
  FAULT_STOP,
  FAULT_LATE,
  FAULT_UNANSWERED,
  FAULT_CUT,
  FAULT_PACED,
  FAULT_PACED_LATE,
  FAULT_LAST_SHORT,
  FAULT_LAST_CUT,
  FAULT_LAST_LABEL,
  FAULT_FULL_STOP,
  FAULT_FULL_CUT,
  FAULT_FULL_EMPTY_LAST,
  FAULT_HELD,
  FAULT_SWAP
} fault_e;

typedef struct {
  bit valid;
  int code;
  int ext_scale;
  int crc_len;
  int unsigned crc_poly;
  int p;
  int s[4];
  int unsigned data_mask[ALF_NUM_RATES];
  int unsigned parity_mask[ALF_NUM_RATES];
  int period[ALF_NUM_RATES];
  int rep[ALF_NUM_RATES];
} pset_t;

class alf_job;
  // Descriptor fields
  int q;
  int unsigned tag;
  int op = ALF_OP_DECODE;
  int pset;
  int rate;
  int max_iter = 4;
  bit et;
  bit harq_combine;
  bit harq_store;
  bit harq_fmt;
  int k = 1024;
  int llr_scale = 16;
  longint unsigned out_addr;
  longint unsigned harq_src;
  longint unsigned harq_dst;
  int unsigned ctrl_extra;
  int unsigned block_extra;
  int unsigned word_0c;
  int unsigned tail_word[6];

  // Stimulus
  int mode;
  int snr_cdb = 300;
  int seed = 1;
  fault_e fault = FAULT_NONE;
  int fault_amount;
  bit read_error;
  bit out_error;
  bit sum_write_error;

  // Buffers that overlap another buffer in flight, whose contents and status are undefined
  bit undefined_outcome;

  // Expectation
  int slot;
  pset_t ps;
  int check_status = -1;
  bit [15:0] allowed;
  int model_status = -1;
  int iterations;
  int clip_count;
  int nonzero_count;
  byte unsigned hd_bytes[];
  byte tx[];
  int tx_len;
  int bound;
  int buf_bytes;
  int src_format = -1;

  // Tracking
  longint fetch_cycle = -1;
  longint req_cycle = -1;
  longint input_end_cycle = -1;
  longint submit_cycle = -1;
  longint done_cycle = -1;
  bit written[];
  int written_count;
  int req_id = -1;
  int seen_status = -1;

  // Port observations for the latency and isolation checks
  longint req_offer_cycle = -1;
  longint req_ready_count = -1;
  longint last_beat_cycle = -1;
  longint end_beat_cycle = -1;
  longint label_cycle = -1;
  longint ref_cycle = -1;
  longint queue_ref_cycle = -1;
  bit harq_header_fail;
  bit cpl_write_error;
  longint cpl_cycle = -1;
  longint latency_margin = -1;
  int timeout_at_req;
  int llrs_accepted;
  int out_id = -1;
  alf_job prev_req;
  alf_job prev_in_queue;
  byte unsigned info_bytes[];
  string kind_name = "";

  function int unsigned ctrl_word();
    int unsigned word;
    word = (int'(op) & 'hF) | ((pset & 'hF) << ALF_DESC_PSET_SHIFT) |
        ((rate & 'h7) << ALF_DESC_RATE_SHIFT) | ((max_iter & 'h1F) << ALF_DESC_MAX_ITER_SHIFT);
    if (et) word |= ALF_DESC_ET;
    if (harq_combine) word |= ALF_DESC_HARQ_COMBINE;
    if (harq_store) word |= ALF_DESC_HARQ_STORE;
    if (harq_fmt) word |= ALF_DESC_HARQ_FMT;
    return word | ctrl_extra;
  endfunction

  function int unsigned block_word();
    return (k & 'hFFFF) | ((llr_scale & 'hFF) << ALF_DESC_LLR_SCALE_SHIFT) | block_extra;
  endfunction

  // Pack the 64-byte descriptor, byte 0 in bits 7:0
  function bit [511:0] encode();
    bit [511:0] line;
    line = '0;
    line[31:0] = tag;
    line[63:32] = ctrl_word();
    line[95:64] = block_word();
    line[127:96] = word_0c;
    line[191:128] = out_addr;
    line[255:192] = harq_src;
    line[319:256] = harq_dst;
    for (int i = 0; i < 6; i++) line[320+32*i+:32] = tail_word[i];
    return line;
  endfunction

  // Statuses of the stream matcher faults, or 0 for any other fault
  function bit [15:0] matcher_allowed();
    bit [15:0] mask = '0;
    case (fault)
      FAULT_PACED: mask[model_status] = 1'b1;
      FAULT_PACED_LATE, FAULT_FULL_STOP: mask[ALF_ST_INPUT_TIMEOUT] = 1'b1;
      FAULT_LAST_SHORT, FAULT_LAST_CUT: mask[ALF_ST_INPUT_SHORT] = 1'b1;
      FAULT_LAST_LABEL: mask[ALF_ST_INPUT_LABEL] = 1'b1;

      // The interface gives no status for these endings, so any input outcome is taken
      FAULT_FULL_CUT, FAULT_FULL_EMPTY_LAST: begin
        mask[model_status] = 1'b1;
        mask[ALF_ST_INPUT_SHORT] = 1'b1;
        mask[ALF_ST_INPUT_LONG] = 1'b1;
        mask[ALF_ST_INPUT_TIMEOUT] = 1'b1;
      end
      default: ;
    endcase
    return mask;
  endfunction

  // Repetition count of the job's rate entry
  function int rep_count();
    int count = ps.rep[rate&'h7];
    return (count < 1 || count > 4) ? 1 : count;
  endfunction

  // Constituent code of the job's set, 0 binary and 1 duo-binary
  function int code();
    return ps.code;
  endfunction

  function bit decodes();
    return allowed[ALF_ST_OK] || allowed[ALF_ST_CRC_FAIL] || allowed[ALF_ST_NO_CRC];
  endfunction

  function string describe();
    return $sformatf(
        "tag 0x%08h q%0d slot %0d K %0d pset %0d CODE %0d rate %0d REP %0d iter %0d et %0d combine %0d store %0d HARQ_FMT %0d mode %0d seed %0d Es/N0 %0d cdB fault %s",
        tag,
        q,
        slot,
        k,
        pset,
        ps.code,
        rate,
        rep_count(),
        max_iter,
        et,
        harq_combine,
        harq_store,
        harq_fmt,
        mode,
        seed,
        snr_cdb,
        fault.name()
    );
  endfunction
endclass

// Byte 0x0A of a HARQ header holds FORMAT in bits 1:0 and CODE in bits 3:2
localparam int HARQ_HDR_FORMAT = 'h0A;
localparam int HARQ_HDR_CODE_LSB =
    ALF_HARQ_HDR_CODE_SHIFT - 8 * (HARQ_HDR_FORMAT - ALF_HARQ_HDR_COUNT_WORD);

// Bytes of a HARQ buffer of K values per stream in a format, header included
function automatic longint unsigned harq_buffer_bytes(int k, int format);
  return 64 + (format == 1 ? 3 * longint'(k) / 2 : 3 * longint'(k));
endfunction

// Greatest common divisor
function automatic int gcd(int a, int b);
  int t;
  while (b != 0) begin
    t = a % b;
    a = b;
    b = t;
  end
  return a;
endfunction

// Windows M of a block. A duo-binary block halves M when a window of K/(2M) couples is not a
// multiple of 4.
function automatic int job_windows(int k, int lanes, int code = 0);
  int windows;
  windows = k / 32;
  if (windows > lanes) windows = lanes;
  if (windows < 1) return 0;
  if (code == 1 && (k / (2 * windows)) % 4 != 0) windows /= 2;
  return windows;
endfunction

// A duo-binary K whose halved windows would hold more than K_max/(2L) couples
function automatic bit duo_k_too_long(int k, int lanes, int k_max);
  int windows = job_windows(k, lanes, 1);
  if (windows < 1 || windows == job_windows(k, lanes, 0)) return 1'b0;
  return k / (2 * windows) > k_max / (2 * lanes);
endfunction

// Decode bound T(K, I) of the interface specification
function automatic int decode_time(int k, int iters, int lanes, int code = 0);
  int windows;
  int half_steps;
  windows = job_windows(k, lanes, code);
  if (windows < 1) return 0;
  half_steps = k / (2 * windows);
  return 2 * iters * (half_steps + 24) + 40;
endfunction

// Mod-4 rule of both codes: (P*l + S(l)) mod 4 one to one over l = 0..3
function automatic bit mod4_rule_ok(int p, int s[4]);
  bit [3:0] seen = '0;
  for (int l = 0; l < 4; l++) seen[(p*l+s[l])%4] = 1'b1;
  return seen == 4'hF;
endfunction

// Duo-binary permutation rules: the mod-4 rule, S(0) and S(3) of one parity, S(1) and S(2) of
// one parity
function automatic bit duo_permutation_ok(int p, int s[4]);
  return mod4_rule_ok(p, s) && s[0] % 2 == s[3] % 2 && s[1] % 2 == s[2] % 2;
endfunction

// Check word of an input request from its number since reset, whose low byte is the ID. EPOCH
// has the high byte to itself.
function automatic int check_word_of(int epoch, int number);
  int reversed;
  reversed = 0;
  for (int b = 0; b < 8; b++) if (number[b]) reversed |= 1 << (7 - b);
  return ((epoch & 'hFF) << 8) | ((reversed ^ ALF_CHECK_SALT ^ (number >> 8)) & 'hFF);
endfunction

// TUSER of a packet beat: the ID below the check word
function automatic bit [STREAM_USER_W-1:0] stream_user(int id, int check);
  return {STREAM_CHECK_W'(check), 8'(id)};
endfunction

function automatic bit decoded_status(int status);
  return status == ALF_ST_OK || status == ALF_ST_CRC_FAIL || status == ALF_ST_NO_CRC;
endfunction
