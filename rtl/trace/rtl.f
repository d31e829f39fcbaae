rtl/trace/mhn_trace.sv
