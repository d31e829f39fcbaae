[tasks]
prove
walk
cover

[options]
prove: mode prove
prove: depth 1
walk: mode prove
walk: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
walk: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D MHN_SMALL mhn_pkg.sv mhn_trk_pkg.sv mhn_rr_arbiter.sv mhn_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mhn_trk_cam.sv mhn_trk_entry.sv mhn_trk_lookup_arb.sv mhn_trk_retire.sv mhn_formal_reset.sv mhn_trk_chain_formal.sv --top mhn_trk_chain_formal --unroll-limit=20000 -G USED=6 -G SLOTS=2 -G LINES=3
walk: read_slang -D MHN_SMALL -D MHN_CHAIN_WALK mhn_pkg.sv mhn_trk_pkg.sv mhn_rr_arbiter.sv mhn_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mhn_trk_cam.sv mhn_trk_entry.sv mhn_trk_lookup_arb.sv mhn_trk_retire.sv mhn_formal_reset.sv mhn_trk_chain_formal.sv --top mhn_trk_chain_formal --unroll-limit=20000 -G USED=6 -G SLOTS=2 -G LINES=3
cover: read_slang -D MHN_SMALL mhn_pkg.sv mhn_trk_pkg.sv mhn_rr_arbiter.sv mhn_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv mhn_trk_cam.sv mhn_trk_entry.sv mhn_trk_lookup_arb.sv mhn_trk_retire.sv mhn_formal_reset.sv mhn_trk_chain_formal.sv --top mhn_trk_chain_formal --unroll-limit=20000 -G USED=6 -G SLOTS=2 -G LINES=3
prep -top mhn_trk_chain_formal

[files]
../../rtl/common/mhn_pkg.sv
../../rtl/tracker/mhn_trk_pkg.sv
../../rtl/common/mhn_rr_arbiter.sv
../../rtl/common/mhn_ram_1r1w.sv
../../rtl/macros/fakeregfile_32x46.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/tracker/mhn_trk_cam.sv
../../rtl/tracker/mhn_trk_entry.sv
../../rtl/tracker/mhn_trk_lookup_arb.sv
../../rtl/tracker/mhn_trk_retire.sv
../mhn_formal_reset.sv
../mhn_trk_chain_formal.sv
