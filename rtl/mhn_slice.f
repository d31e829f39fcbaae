-f rtl/mhn_common.f
-f rtl/ingress/rtl.f
-f rtl/tracker/rtl.f
-f rtl/filter/rtl.f
-f rtl/backinv/rtl.f
-f rtl/snoop/rtl.f
-f rtl/databuf/rtl.f
-f rtl/memory/rtl.f
-f rtl/io/rtl.f
-f rtl/atomic/rtl.f
-f rtl/trace/rtl.f
-f rtl/regs/rtl.f
-f rtl/top/rtl.f
