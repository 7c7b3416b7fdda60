alr_fetch_pkg.sv
alr_fetch_axi.sv
alr_fetch_wr_arb.sv
alr_fetch_ring.sv
alr_fetch_src.sv
alr_fetch_unpack.sv
alr_fetch_dispatch.sv
alr_fetch_pmv.sv
alr_fetch_alloc.sv
alr_fetch_seq.sv
alr_fetch.sv
