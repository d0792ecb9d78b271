dv/gate/crn_xstart_tb.sv
dv/gate/crn_rfm_engine.sv
