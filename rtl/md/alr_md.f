alr_md_pkg.sv
alr_md_sres.sv
alr_md_walk.sv
alr_md_store.sv
alr_md_line.sv
alr_md_nbr.sv
alr_md_pred.sv
alr_md_tu.sv
alr_md_icand.sv
alr_md_charge.sv
alr_md_pair.sv
alr_md_guard.sv
alr_md_fguard.sv
alr_md_qp.sv
alr_md_record.sv
alr_md_tail.sv
alr_md_cmd.sv
alr_md_refine.sv
alr_md_cguard.sv
alr_md_budget.sv
alr_md_decide.sv
alr_md_pu.sv
alr_md_ipu.sv
alr_md_fsm.sv
alr_md_seq.sv
alr_md_syn.sv
alr_md_coef.sv
alr_md_rec.sv
alr_md_bs.sv
alr_md_mvw.sv
alr_md.sv
