// Duo-binary tests, included in alf_env

  // Duo-binary sets of the directed tests, on sets 13 to 15, which the quick tests leave free
  localparam int DUO_SET = 13;
  localparam int DUO_SET_SMALL = 14;
  localparam int DUO_SET_NO_CRC = 15;

  // Rate entries 4 to 7 of the duo-binary sets
  localparam int DUO_RATE_HALF = 4;
  localparam int DUO_RATE_REP2 = 5;
  localparam int DUO_RATE_HIGH_REP2 = 6;
  localparam int DUO_RATE_HALF_W = 7;

  // Duo-binary set with the reference entries 0 to 3, R = 1/2 keeping Y (entry 4) and W
  // (entry 7), and the 1/3 and 8/9 masks at REP = 2 (entries 5 and 6)
  function pset_t make_duo_pset(int p, int s0, int s1, int s2, int s3, int crc_len,
                                int unsigned crc_poly, int ext_scale);
    pset_t ps = make_pset(p, s0, s1, s2, s3, crc_len, crc_poly, ext_scale);
    ps.code = 1;
    for (int r = DUO_RATE_HALF; r < ALF_NUM_RATES; r++) begin
      ps.data_mask[r] = 'h0003;
      ps.parity_mask[r] = 'h0001;
      ps.period[r] = 2;
      ps.rep[r] = 1;
    end
    ps.parity_mask[DUO_RATE_HALF_W] = 'h0002;
    ps.data_mask[DUO_RATE_REP2] = 'h0001;
    ps.period[DUO_RATE_REP2] = 1;
    ps.rep[DUO_RATE_REP2] = 2;
    ps.data_mask[DUO_RATE_HIGH_REP2] = 'hFEFE;
    ps.parity_mask[DUO_RATE_HIGH_REP2] = 'h0005;
    ps.period[DUO_RATE_HIGH_REP2] = 16;
    ps.rep[DUO_RATE_HIGH_REP2] = 2;
    return ps;
  endfunction

  // P = 67 with shifts of class map (2, 1, 0, 3), which decodes every reference rate, with a
  // 16-bit CRC and without one, and the reference small interleaver for K = 128, where P = 67 is
  // not below K/2
  task program_duo_psets();
    host.program_pset(DUO_SET, make_duo_pset(67, 2, 14, 26, 6, 16, 'h1021, 6));
    host.program_pset(DUO_SET_SMALL, make_duo_pset(9, 3, 13, 27, 5, 16, 'h1021, 6));
    host.program_pset(DUO_SET_NO_CRC, make_duo_pset(67, 2, 14, 26, 6, 0, 0, 6));
  endtask

  task bring_up_duo(int dq_log2 = 5, int cq_log2 = 5);
    bring_up(dq_log2, cq_log2);
    program_duo_psets();
  endtask

  task reprogram_duo();
    reprogram();
    program_duo_psets();
  endtask

  function int duo_set_for(int k);
    return k == 128 ? DUO_SET_SMALL : DUO_SET;
  endfunction

  // Change the code of a set and keep every other field
  task recode_pset(int set, int code);
    pset_t ps = host.psets[set];
    ps.code = code;
    host.program_pset(set, ps);
  endtask

  // CODE of a HARQ header in memory
  function int harq_header_code(longint unsigned addr);
    return (int'(mem.read_byte(addr + HARQ_HDR_FORMAT)) >> HARQ_HDR_CODE_LSB) & 3;
  endfunction

  function int count_bit_errors(byte unsigned decoded[], chandle enc, int k);
    int errors = 0;
    for (int i = 0; i < k; i++) if (decoded[i/8][i%8] != alf_dpi_enc_bit(enc, i)) errors++;
    return errors;
  endfunction

  // One block through the encoder and back: an encode job, a decode of its coded bits through
  // the model channel at 15 dB, a noiseless block and an AWGN block of the same set and rate.
  // Where two information words give one coded block, the clean blocks are compared with the
  // model only.
  task duo_loop_case(int q, int k, int rate, int snr_cdb, bit one_word = 1'b1);
    int pset = duo_set_for(k);
    int info = 7000 + k + 10 * rate;
    int errors;
    int wrong_bytes;
    alf_job e = enc_job(q, k, pset, rate);
    alf_job loop = job(q, k, pset, rate, 6, 0, 1500);
    alf_job clean = job((q + 1) % 4, k, pset, rate, 6, 1);
    alf_job noisy = job((q + 2) % 4, k, pset, rate, 4, 0, snr_cdb);
    hx.info_seed[e.tag] = info;
    hx.info_seed[loop.tag] = info;
    loop.et = 1'b1;
    loop.llr_scale = 4;
    clean.et = 1'b1;
    host.submit(e);
    host.submit(loop);
    host.submit(clean);
    host.submit(noisy);
    wait_done();

    alf_log::check(e.seen_status == ALF_ST_OK, $sformatf(
                   "K %0d rate entry %0d encode status %0d", k, rate, e.seen_status));
    alf_log::check(decoded_status(noisy.seen_status), $sformatf(
                   "K %0d rate entry %0d AWGN block at %0d cdB: status %0d", k, rate, snr_cdb,
                   noisy.seen_status));
    if (!one_word) begin
      alf_log::note($sformatf("K %0d rate entry %0d: clean blocks decoded with status %0d and %0d",
                              k, rate, loop.seen_status, clean.seen_status));
      return;
    end
    errors = count_bit_errors(loop.hd_bytes, hx.enc_models[e.tag], k);
    alf_log::check(loop.seen_status == ALF_ST_OK && errors == 0, $sformatf(
                   "K %0d rate entry %0d closed loop: decode status %0d, %0d bits differ from the encoder's input",
                   k, rate, loop.seen_status, errors));
    wrong_bytes = 0;
    foreach (clean.info_bytes[i]) if (clean.hd_bytes[i] != clean.info_bytes[i]) wrong_bytes++;
    alf_log::check(clean.seen_status == ALF_ST_OK && wrong_bytes == 0, $sformatf(
                   "K %0d rate entry %0d noiseless block: status %0d, %0d bytes differ from the information",
                   k, rate, clean.seen_status, wrong_bytes));
  endtask

  // Duo-binary at every rate kind, at K of 4 and 8 lanes' windows, 16 windows with 32 lanes and
  // the largest K
  task test_duo_closed_loop();
    int sizes[5] = '{128, 1024, 1152, 3968, 8192};
    int snr_of_rate[ALF_NUM_RATES] = '{100, 300, 600, 600, 200, 0, 300, 200};
    int n = 0;
    bring_up_duo();
    foreach (sizes[s]) begin
      int rates[$];
      case (sizes[s])
        128: rates = '{0, 1, 2, DUO_RATE_HALF, DUO_RATE_REP2};
        1024:
        rates = '{0, 1, 2, 3, DUO_RATE_HALF, DUO_RATE_REP2, DUO_RATE_HIGH_REP2, DUO_RATE_HALF_W};
        1152: rates = '{0, 2, DUO_RATE_HALF};
        3968: rates = '{0, 2};
        default: rates = '{0, 2, DUO_RATE_REP2};
      endcase
      // The 8/9 masks at K = 128 on set 14 leave two information words per coded block, because
      // flipping bits 0, 8, ..., 120 changes no coded bit
      foreach (rates[r]) begin
        alf_log::note($sformatf("closed loop at K = %0d, rate entry %0d", sizes[s], rates[r]));
        duo_loop_case(n % 4, sizes[s], rates[r], snr_of_rate[rates[r]],
                      !(sizes[s] == 128 && rates[r] == 2));
        n++;
      end
    end
    cod.final_check();
  endtask

  // Binary and duo-binary jobs in turn through the engine and the encoder, over the K classes
  // and rate entries, then the same payload twice in a row with early termination
  task test_duo_alternate();
    int classes[5] = '{128, 640, 1152, 2048, 8192};
    int rates[5] = '{0, 1, 2, 3, DUO_RATE_HALF};
    int sizes[2] = '{1024, 1152};
    alf_job sent[$];
    int n = 0;
    bring_up_duo();
    foreach (classes[c]) begin
      alf_log::note($sformatf("both codes in turn at K = %0d", classes[c]));
      foreach (rates[r])
        for (int code = 0; code < 2; code++) begin
          alf_job j = job(n % 4, classes[c], code == 1 ? duo_set_for(classes[c]) : 0, rates[r], 2,
                          0, 300 + 40 * r);
          j.et = 1'b1;
          host.submit(j);
          sent.push_back(j);
          n++;
        end
      wait_done();
    end

    // Each payload as binary, duo-binary, duo-binary and binary on one queue
    foreach (sizes[s]) begin
      int seed = int'($urandom);
      int codes[4] = '{0, 1, 1, 0};
      alf_log::note($sformatf("one payload four times at K = %0d", sizes[s]));
      foreach (codes[i]) begin
        alf_job j = job(0, sizes[s], codes[i] == 1 ? DUO_SET : 0, 0, 8, 0, 60);
        j.et = 1'b1;
        j.seed = seed;
        host.submit(j);
        sent.push_back(j);
      end
      foreach (codes[i]) begin
        alf_job e = enc_job(1, sizes[s], codes[i] == 1 ? DUO_SET : 0, 1);
        hx.info_seed[e.tag] = seed;
        host.submit(e);
      end
      host.submit(job(2, 512, DUO_SET, 2, 4, 0, 500));
      finish_enc();
    end
    foreach (sent[i])
      if (!decoded_status(sent[i].seen_status))
        alf_log::fail($sformatf("%s did not decode: status %0d", sent[i].describe(),
                                sent[i].seen_status));
  endtask

  // HARQ in both formats, across codes, and on a buffer of the released header layout
  task test_duo_harq();
    longint unsigned duo_commit;
    longint unsigned binary_commit;
    longint unsigned dests[4];
    longint unsigned released;
    longint unsigned released_dest;
    longint unsigned reserved;
    alf_job j;
    alf_job mismatched[$];
    bring_up_duo();
    set_timeout_all(1500);
    harq_format_sequence("duo chase 8-4-8", 0, 1024, '{2, 2, 2}, '{0, 1, 0}, 200, 301, DUO_SET);
    harq_format_sequence("duo IR 4-8-4", 1, 2048, '{2, 1, 0}, '{1, 0, 1}, -100, 302, DUO_SET);
    harq_format_sequence("duo IR at K = 1,152", 2, 1152, '{2, 0}, '{0, 1}, 0, 303, DUO_SET);
    harq_format_sequence("duo chase at K = 128", 3, 128, '{1, 1}, '{1, 0}, 200, 304,
                         DUO_SET_SMALL);

    // One commit of each code on set 13, whose code changes between the jobs
    duo_commit = hx.alloc_harq();
    binary_commit = hx.alloc_harq();
    foreach (dests[i]) begin
      dests[i] = hx.alloc_harq();
      hx.harq_prefill(dests[i], 1, 1024, DUO_SET, 4, 9, -1, i % 2, i % 2);
    end
    j = harq_tx(0, 1024, 2, 0, duo_commit, 311, 200, DUO_SET, 0);
    host.submit(j);
    wait_done();
    recode_pset(DUO_SET, 0);
    j = harq_tx(1, 1024, 2, 0, binary_commit, 312, 200, DUO_SET, 1);
    host.submit(j);
    wait_done();
    alf_log::check(harq_header_code(duo_commit) == 1 && harq_header_code(binary_commit) == 0,
                   $sformatf("CODE of the duo-binary commit %0d, of the binary commit %0d",
                             harq_header_code(duo_commit), harq_header_code(binary_commit)));
    hx.check_harq(duo_commit, "duo-binary commit");
    hx.check_harq(binary_commit, "binary commit on the same set");

    // A source of the other code fails alone, and the next job still combines with it
    alf_log::note("sources of the other code");
    j = harq_tx(2, 1024, 1, duo_commit, dests[0], 311, 200, DUO_SET, 0);
    mismatched.push_back(j);
    host.submit(j);
    host.submit(job(2, 512, 0, 1, 3, 0, 400));
    wait_done();
    recode_pset(DUO_SET, 1);
    j = harq_tx(3, 1024, 1, binary_commit, dests[1], 312, 200, DUO_SET, 1);
    mismatched.push_back(j);
    host.submit(j);
    host.submit(job(3, 512, DUO_SET, 1, 3, 0, 400));
    j = harq_tx(0, 1024, 1, binary_commit, 0, 312, 200, DUO_SET, 0);
    mismatched.push_back(j);
    host.submit(j);

    // A header of a reserved CODE matches no job
    reserved = hx.alloc_harq();
    hx.harq_prefill(reserved, 1, 1024, DUO_SET, 2, 0, 313, 0, 2);
    j = harq_tx(1, 1024, 1, reserved, 0, 311, 200, DUO_SET, 0);
    mismatched.push_back(j);
    host.submit(j);
    wait_done();
    foreach (mismatched[i])
      alf_log::check(mismatched[i].seen_status == ALF_ST_HARQ_MISMATCH &&
                     mismatched[i].req_cycle < 0, $sformatf(
                     "source of the other code %0d: status %0d, input requested %0d", i,
                     mismatched[i].seen_status, mismatched[i].req_cycle >= 0));
    hx.check_harq(duo_commit, "duo-binary commit after a binary job named it");
    hx.check_harq(binary_commit, "binary commit after duo-binary jobs named it");
    hx.check_harq(reserved, "source of a reserved CODE");
    hx.check_harq(dests[0], "destination of a binary job on a duo-binary source");
    hx.check_harq(dests[1], "destination of a duo-binary job on a binary source");

    j = harq_tx(1, 1024, 0, duo_commit, dests[2], 311, 200, DUO_SET, 0);
    host.submit(j);
    wait_done();
    hx.check_harq(dests[2], "duo-binary retransmission on the kept duo-binary commit");
    recode_pset(DUO_SET, 0);
    j = harq_tx(2, 1024, 0, binary_commit, dests[3], 312, 200, DUO_SET, 1);
    host.submit(j);
    wait_done();
    hx.check_harq(dests[3], "binary retransmission on the kept binary commit");
    alf_log::check(harq_header_code(dests[2]) == 1 && harq_header_code(dests[3]) == 0, $sformatf(
                   "CODE of the duo-binary retransmission %0d, of the binary one %0d",
                   harq_header_code(dests[2]), harq_header_code(dests[3])));
    recode_pset(DUO_SET, 1);

    // Headers as the released design wrote them hold CODE 0 and read as binary buffers
    alf_log::note("sources written before CODE existed");
    for (int format = 0; format < 2; format++) begin
      released = hx.alloc_harq();
      released_dest = hx.alloc_harq();
      hx.harq_prefill(released, 1, 512, 0, 3, 0, 321 + format, format, 0);
      j = harq_tx(3, 512, 1, released, released_dest, -1, 300, 0, 1 - format);
      host.submit(j);
      wait_done();
      alf_log::check(decoded_status(j.seen_status), $sformatf(
                     "binary job on a released %0d-bit source: status %0d", format == 1 ? 4 : 8,
                     j.seen_status));
      hx.check_harq(released, "released source");
      hx.check_harq(released_dest, "destination of a binary job on a released source");
    end
  endtask

  // Reserved codes, the duo-binary rules on K, P and S, and permutations that the checker
  // rejects before any input or HARQ access
  task test_duo_checks();
    // Sets of this test
    localparam int CODE2_SET = 3;
    localparam int CODE3_SET = 4;
    localparam int NOT_VALID_SET = 5;
    localparam int P_LIMIT_SET = 6;
    localparam int S_LIMIT_SET = 7;
    localparam int S_LIMIT_BINARY_SET = 8;
    localparam int DB3_SET = 9;
    localparam int DB3_CRC_SET = 10;
    localparam int PARITY_SET = 11;
    localparam int PARITY_BINARY_SET = 12;
    bit ship = cfg.num_lanes == 32;
    pset_t ps;
    alf_job j;
    alf_job rejected[$];
    longint unsigned dests[$];
    longint unsigned source;
    int collision_sets[3] = '{DB3_SET, DB3_CRC_SET, PARITY_SET};
    int multiples_of_7[4] = '{896, 1792, 2688, 7168};
    int long_k[5] = '{4224, 7808, 3968, 4096, 4352};
    alf_job long_jobs[$];
    bring_up_duo();

    ps = make_duo_pset(67, 2, 14, 26, 6, 16, 'h1021, 6);
    ps.code = 2;
    host.program_pset(CODE2_SET, ps);
    ps.code = 3;
    host.program_pset(CODE3_SET, ps);
    ps = make_duo_pset(67, 2, 14, 26, 6, 16, 'h1021, 6);
    ps.valid = 1'b0;
    host.program_pset(NOT_VALID_SET, ps);
    host.program_pset(P_LIMIT_SET, make_duo_pset(129, 0, 0, 0, 0, 16, 'h1021, 6));
    host.program_pset(S_LIMIT_SET, make_duo_pset(127, 128, 0, 0, 0, 16, 'h1021, 6));
    host.program_pset(S_LIMIT_BINARY_SET, make_pset(127, 128, 0, 0, 0, 16, 'h1021, 6));
    host.program_pset(DB3_SET, make_duo_pset(1, 0, 0, 2, 2, 0, 0, 6));
    host.program_pset(DB3_CRC_SET, make_duo_pset(1, 0, 0, 2, 2, 16, 'h1021, 6));
    host.program_pset(PARITY_SET, make_duo_pset(67, 4, 14, 25, 9, 16, 'h1021, 6));
    host.program_pset(PARITY_BINARY_SET, make_pset(67, 4, 14, 25, 9, 16, 'h1021, 6));

    // The model's window counts and permutation rules against the testbench's own
    check_duo_model();

    // Reserved codes, for decode and encode
    alf_log::note("reserved codes");
    for (int set = CODE2_SET; set <= CODE3_SET; set++) begin
      host.submit(job(0, 1024, set, 0, 3, 0, 300));
      host.submit(enc_job(0, 1024, set, 0));
    end
    host.submit(job(0, 1024, DUO_SET, 0, 3, 0, 300));

    // Multiples of 7, and the K that 32 lanes cannot hold in 16 windows. The K check reads CODE
    // also from a set that is not VALID.
    alf_log::note($sformatf("duo-binary K rules with %0d lanes", cfg.num_lanes));
    foreach (multiples_of_7[i]) begin
      host.submit(job(1, multiples_of_7[i], DUO_SET, 0, 2, 0, 300));
      host.submit(enc_job(1, multiples_of_7[i], DUO_SET, 1));
    end
    foreach (long_k[i]) begin
      j = job(2, long_k[i], DUO_SET, 2, 2, 0, 600);
      host.submit(j);
      long_jobs.push_back(j);
      j = enc_job(2, long_k[i], DUO_SET, 2);
      host.submit(j);
      long_jobs.push_back(j);
      host.submit(job(3, long_k[i], 0, 2, 2, 0, 600));
    end
    j = job(3, 4224, NOT_VALID_SET, 2, 2, 0, 600);
    host.submit(j);
    long_jobs.push_back(j);
    j = enc_job(3, 7808, NOT_VALID_SET, 0);
    host.submit(j);
    long_jobs.push_back(j);
    finish_enc();
    foreach (long_jobs[i]) begin
      int expected = -1;
      if (ship && long_jobs[i].k % 256 == 128 && long_jobs[i].k > 4096) expected = ALF_ST_K_INVALID;
      else if (long_jobs[i].pset == NOT_VALID_SET) expected = ALF_ST_PSET_INVALID;
      alf_log::check(expected >= 0 ? long_jobs[i].seen_status == expected :
                     (long_jobs[i].op == ALF_OP_ENCODE ? long_jobs[i].seen_status == ALF_ST_OK :
                      decoded_status(long_jobs[i].seen_status)), $sformatf(
                     "duo-binary %s at K = %0d on set %0d: status %0d",
                     long_jobs[i].op == ALF_OP_ENCODE ? "encode" : "decode", long_jobs[i].k,
                     long_jobs[i].pset, long_jobs[i].seen_status));
    end

    // P and S against K/2
    alf_log::note("P and S against K/2");
    for (int i = 0; i < 4; i++) begin
      int set = i < 2 ? P_LIMIT_SET : S_LIMIT_SET;
      int k = i % 2 == 0 ? 256 : 512;
      host.submit(job(i, k, set, 0, 3, 0, 300));
      host.submit(enc_job(i, k, set, 1));
    end
    host.submit(job(0, 256, S_LIMIT_BINARY_SET, 0, 3, 0, 300));
    host.submit(enc_job(1, 256, S_LIMIT_BINARY_SET, 0));
    wait_done();

    // Rejected permutations right after a good block on the one engine, each with HARQ
    // buffers whose headers must stay as they are
    alf_log::note("permutations rejected by the descriptor checks");
    source = hx.alloc_harq();
    hx.harq_prefill(source, 1, 1024, DB3_SET, 2, 0, 331, 0, 1);
    foreach (collision_sets[c]) begin
      longint unsigned dst = hx.alloc_harq();
      hx.harq_prefill(dst, 1, 1024, collision_sets[c], 5, 0, 332 + c, c % 2, 1);
      dests.push_back(dst);
      host.submit(job(0, 1024, DUO_SET, c, 3, 0, 400));
      j = job(0, 1024, collision_sets[c], 0, 3, 0, 400);
      j.harq_store = 1'b1;
      j.harq_dst = dst;
      j.harq_fmt = c % 2 == 1;
      j.harq_combine = c == 0;
      j.harq_src = c == 0 ? source : 0;
      rejected.push_back(j);
      host.submit(j);
      host.submit(enc_job(1, 1024, DUO_SET, c));
      j = enc_job(1, 1024, collision_sets[c], c);
      rejected.push_back(j);
      host.submit(j);
    end
    host.submit(job(2, 1024, PARITY_BINARY_SET, 0, 3, 0, 400));
    host.submit(enc_job(2, 1024, PARITY_BINARY_SET, 2));
    finish_enc();
    foreach (rejected[i])
      alf_log::check(rejected[i].seen_status == ALF_ST_ILV_COLLISION && rejected[i].req_cycle < 0 &&
                     rejected[i].written_count == 0, $sformatf(
                     "%s rejected: status %0d, input requested %0d, %0d output bytes written",
                     rejected[i].op == ALF_OP_ENCODE ? "encode" : "decode", rejected[i].seen_status,
                     rejected[i].req_cycle >= 0, rejected[i].written_count));
    hx.check_harq(source, "source of a rejected permutation");
    foreach (dests[i]) hx.check_harq(dests[i], $sformatf("destination of rejected set %0d", i));
  endtask

  // Window counts of both modes, the duo-binary K rule and the permutation rules, model against
  // testbench
  task check_duo_model();
    int sizes[10] = '{128, 256, 640, 1024, 1152, 2176, 3968, 4096, 4224, 8192};
    int lanes[2] = '{4, 32};
    int mismatches = 0;
    foreach (lanes[l])
      foreach (sizes[n])
        for (int code = 0; code < 2; code++) begin
          chandle model = alf_dpi_job_new(sizes[n], lanes[l], 67, 3, 13, 27, 5, 1, 1, 1, 6,
                                          'h1021, 16, 4, 0, 16);
          int windows = job_windows(sizes[n], lanes[l], code);
          if (code != 0) alf_dpi_job_set_code(model, code);
          if (alf_dpi_job_windows(model) != windows ||
              alf_dpi_job_win_steps(model) != sizes[n] / (2 * windows)) begin
            mismatches++;
            alf_log::fail($sformatf(
                          "K %0d, %0d lanes, CODE %0d: model M %0d W %0d, testbench M %0d W %0d",
                          sizes[n], lanes[l], code, alf_dpi_job_windows(model),
                          alf_dpi_job_win_steps(model), windows, sizes[n] / (2 * windows)));
          end
          alf_dpi_job_free(model);
        end
    foreach (lanes[l])
      for (int k = 128; k <= int'(cfg.k_max); k += 128) begin
        bit valid = k % 7 != 0 && !duo_k_too_long(k, lanes[l], int'(cfg.k_max));
        if ((alf_dpi_duo_k_valid(k, lanes[l], int'(cfg.k_max)) != 0) != valid) begin
          mismatches++;
          alf_log::fail($sformatf("K %0d, %0d lanes: model takes the duo-binary K %0d, testbench %0d",
                                  k, lanes[l], alf_dpi_duo_k_valid(k, lanes[l], int'(cfg.k_max)),
                                  valid));
        end
      end
    for (int set = 0; set < ALF_NUM_PSETS; set++) begin
      pset_t ps = host.psets[set];
      chandle model = alf_dpi_job_new(1024, int'(cfg.num_lanes), ps.p, ps.s[0], ps.s[1], ps.s[2],
                                      ps.s[3], 1, 1, 1, 6, 'h1021, 16, 4, 0, 16);
      alf_dpi_job_set_code(model, 1);
      if ((alf_dpi_duo_rules_ok(model) != 0) != duo_permutation_ok(ps.p, ps.s)) begin
        mismatches++;
        alf_log::fail($sformatf("set %0d: model permutation rules %0d, testbench %0d", set,
                                alf_dpi_duo_rules_ok(model), duo_permutation_ok(ps.p, ps.s)));
      end
      alf_dpi_job_free(model);
    end
    alf_log::check(mismatches == 0,
                   "model and testbench agree on windows, duo-binary K and permutation rules");
  endtask

  // Erased blocks never report OK
  task test_duo_erasure();
    alf_job erased[$];
    int sizes[4] = '{128, 1024, 1152, 4096};
    int sets[3] = '{DUO_SET, DUO_SET_NO_CRC, DUO_SET};
    int rates[3] = '{0, 2, DUO_RATE_REP2};
    bring_up_duo();
    foreach (sizes[n])
      foreach (sets[i]) begin
        alf_job j = job((n + i) % 4, sizes[n], sizes[n] == 128 ? DUO_SET_SMALL : sets[i],
                        rates[i], 4, 2);
        j.et = 1'b1;
        host.submit(j);
        erased.push_back(j);
      end
    wait_done();
    foreach (erased[i])
      alf_log::check(erased[i].seen_status >= 0 && erased[i].seen_status != ALF_ST_OK, $sformatf(
                     "erased duo-binary block K %0d rate entry %0d: status %0d", erased[i].k,
                     erased[i].rate, erased[i].seen_status));
  endtask

  // Saturated input with the sent sign, random signs and the opposite sign, bit-exact
  task test_duo_saturated();
    alf_job sent[$];
    int sizes[4] = '{128, 1024, 1152, 2048};
    int rates[3] = '{0, 2, DUO_RATE_REP2};
    int scales[3] = '{16, 255, 2};
    bring_up_duo();
    for (int mode = 5; mode >= 3; mode--)
      foreach (sizes[n])
        foreach (rates[r]) begin
          alf_job j = job((n + r) % 4, sizes[n], duo_set_for(sizes[n]), rates[r], 4, mode);
          j.llr_scale = scales[r];
          j.et = r == 1;
          host.submit(j);
          sent.push_back(j);
        end
    wait_done();
    foreach (sent[i])
      alf_log::check(decoded_status(sent[i].seen_status), $sformatf(
                     "saturated duo-binary block mode %0d K %0d rate entry %0d: status %0d",
                     sent[i].mode, sent[i].k, sent[i].rate, sent[i].seen_status));
  endtask

  // Reset while the engine decodes a duo-binary block, then a good job of each kind
  task test_duo_reset_decode();
    alf_job long_job;
    int drops;
    int waited;
    bring_up_duo();
    set_timeout_all(3000);
    long_job = job(0, 8192, DUO_SET, 0, 8, 0, 300);
    host.submit(long_job);
    host.submit(job(1, 1152, DUO_SET, 2, 4, 0, 500));
    waited = 0;
    while (long_job.end_beat_cycle < 0 && waited < 60000) begin
      @(posedge ctl.clk);
      waited++;
    end
    wait_cycles(decode_time(8192, 8, int'(cfg.num_lanes), 1) / 3);
    alf_log::check(long_job.end_beat_cycle >= 0 && long_job.seen_status < 0, $sformatf(
                   "reset in mid-decode, %0d cycles after the last input beat",
                   longint'(now_cycle) - long_job.end_beat_cycle));
    reset_and_touch(drops);
    wait_cycles(50);
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == drops, $sformatf(
                   "DROP_COUNT %0d after one bit-stream packet without a job", drop_count));
    host.wr(ALF_REG_DROP_COUNT_LO, 0);
    src.packets_drained  = 0;
    bits.packets_drained = 0;

    // Decode and encode again from a clean state
    reprogram_duo();
    set_timeout_all(3000);
    host.submit(job(0, 8192, DUO_SET, 0, 3, 0, 300));
    host.submit(job(1, 1152, DUO_SET, 2, 4, 0, 500));
    host.submit(job(2, 512, 0, 1, 3, 0, 400));
    host.submit(enc_job(3, 1024, DUO_SET, 1));
    finish_enc();
    check_counters = 1'b1;
  endtask

  // Reset while the encoder sends a duo-binary block, then encode again
  task test_duo_reset_encode();
    int drops;
    int waited;
    bring_up_duo();
    set_timeout_all(3000);
    for (int i = 0; i < 4; i++) host.submit(enc_job(i, 4096, DUO_SET, i % 3));
    waited = 0;
    while (cod.beats_total < 10 && waited < 40000) begin
      @(posedge ctl.clk);
      waited++;
    end
    alf_log::check(cod.beats_total >= 10, $sformatf(
                   "reset in mid-encode after %0d coded beats", cod.beats_total));
    reset_and_touch(drops);
    wait_cycles(50);
    host.read_counter(ALF_REG_DROP_COUNT_LO, drop_count);
    alf_log::check(drop_count == drops, $sformatf(
                   "DROP_COUNT %0d after one bit-stream packet without a job", drop_count));
    host.wr(ALF_REG_DROP_COUNT_LO, 0);
    src.packets_drained  = 0;
    bits.packets_drained = 0;

    reprogram_duo();
    set_timeout_all(3000);
    for (int rate = 0; rate < ALF_NUM_RATES; rate++)
      host.submit(enc_job(rate % 4, 1152, DUO_SET, rate));
    host.submit(enc_job(0, 1024, 0, 1));
    host.submit(job(1, 1024, DUO_SET, 1, 3, 0, 400));
    finish_enc();
    check_counters = 1'b1;
  endtask

  // Names of the duo-binary tests
  task run_duo_test(output bit found);
    found = 1'b1;
    case (test_name)
      "duo_closed_loop": test_duo_closed_loop();
      "duo_alternate": test_duo_alternate();
      "duo_harq": test_duo_harq();
      "duo_checks": test_duo_checks();
      "duo_erasure": test_duo_erasure();
      "duo_saturated": test_duo_saturated();
      "duo_reset_decode": test_duo_reset_decode();
      "duo_reset_encode": test_duo_reset_encode();
      "enc_throughput_duo": test_enc_throughput(1'b1);
      "throughput_duo": test_throughput(1'b0, 0, 0, 0, 1'b1);
      "throughput_duo_harq": test_throughput(1'b1, 0, 0, 0, 1'b1);
      "throughput_duo_1152": test_throughput(1'b0, 0, 0, 0, 1'b1, 1152);
      default: found = 1'b0;
    endcase
  endtask
