// Places the coverage writer in the top module of every coverage build.
// A bind to a module that is not in the build is ignored by Verilator, and
// make coverage fails a test that leaves no coverage file.
bind lm_top lm_cov_dump u_cov_dump ();
bind lm_regs lm_cov_dump u_cov_dump ();
bind tb_agb_top lm_cov_dump u_cov_dump ();
bind tb_didt_top lm_cov_dump u_cov_dump ();
bind tb_droop_top lm_cov_dump u_cov_dump ();
bind tb_loops lm_cov_dump u_cov_dump ();
bind tb_pmeter_top lm_cov_dump u_cov_dump ();
bind tb_safe_top lm_cov_dump u_cov_dump ();
bind tb_snsif_top lm_cov_dump u_cov_dump ();
bind tb_therm_top lm_cov_dump u_cov_dump ();
bind tb_valert_top lm_cov_dump u_cov_dump ();
bind tb_vfseq_top lm_cov_dump u_cov_dump ();
