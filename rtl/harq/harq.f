rtl/harq/alf_harq_buf.sv
rtl/harq/alf_harq_hdr.sv
rtl/harq/alf_harq_rd.sv
rtl/harq/alf_harq_wr.sv
rtl/harq/alf_harq_slice_part.sv
rtl/harq/alf_harq_quant.sv
rtl/harq/alf_harq_comb.sv
rtl/harq/alf_harq.sv
