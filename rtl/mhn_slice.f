-f rtl/mhn_common.f
rtl/ingress/mhn_ingress.sv
rtl/tracker/mhn_tracker_table.sv
rtl/filter/mhn_sf_pipeline.sv
rtl/backinv/mhn_bi_engine.sv
rtl/snoop/mhn_snoop.sv
rtl/databuf/mhn_data_buffer.sv
rtl/memory/mhn_mem_master.sv
rtl/io/mhn_io_slave.sv
rtl/atomic/mhn_atomic_alu.sv
rtl/trace/mhn_trace.sv
rtl/regs/mhn_regs.sv
rtl/top/mhn_slice.sv
