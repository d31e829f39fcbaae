rtl/backinv/mhn_bi_port.sv
rtl/backinv/mhn_bi_engine.sv
