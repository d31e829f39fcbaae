+define+MHN_SMALL
-f rtl/mhn_slice.f
