rtl/front/alf_chan_loader.sv
rtl/front/alf_rate_rec.sv
