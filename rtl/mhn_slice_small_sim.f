+define+MHN_SMALL
-f rtl/mhn_slice_sim.f
