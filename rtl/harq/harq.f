rtl/harq/alf_harq_buf.sv
rtl/harq/alf_harq_hdr.sv
rtl/harq/alf_harq_rd.sv
rtl/harq/alf_harq_wr.sv
rtl/harq/alf_harq_flag_copy.sv
rtl/harq/alf_harq_comb.sv
rtl/harq/alf_harq.sv
