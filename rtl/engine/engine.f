rtl/engine/alf_engine.sv
