// Gate-level top test, included in alf_env

// One decode, one encode and one malformed descriptor, short enough for the netlist
task test_gate();
  alf_job decode;
  alf_job encode;
  alf_job malformed;
  bring_up();

  // Submit the three jobs to three queues
  decode = job(0, 512, 0, 1, 3, 0, 600);
  host.submit(decode);
  encode = enc_job(1, 512, 0, 1);
  host.submit(encode);
  malformed = job(2, 512);
  malformed.ctrl_extra = 'h8000_0000;
  host.submit(malformed);
  finish_enc();

  // Check the outcome of each on top of the scoreboard's comparison with the model
  alf_log::check(decode.seen_status == ALF_ST_OK, $sformatf("decode status %0d", decode.seen_status
                 ));
  alf_log::check(encode.seen_status == ALF_ST_OK, $sformatf("encode status %0d", encode.seen_status
                 ));
  alf_log::check(malformed.seen_status == ALF_ST_DESC_INVALID, $sformatf(
                 "malformed descriptor status %0d", malformed.seen_status));
endtask

task run_gate_test(output bit found);
  found = 1'b1;
  case (test_name)
    "gate":  test_gate();
    default: found = 1'b0;
  endcase
endtask
