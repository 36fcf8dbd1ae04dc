// Writes the coverage data of the whole model from its final block.
module bgn_cov_dump;
  import "DPI-C" function void bgn_cov_write();

  final bgn_cov_write();
endmodule

// One bind per testbench top. A bind whose module is not in the build is ignored.
bind bgn_top bgn_cov_dump u_cov_dump ();
bind tb_common bgn_cov_dump u_cov_dump ();
bind tb_enc bgn_cov_dump u_cov_dump ();
bind tb_sch_top bgn_cov_dump u_cov_dump ();
bind tb_ramtile bgn_cov_dump u_cov_dump ();
bind bgn_hdd bgn_cov_dump u_cov_dump ();
bind bgn_syn bgn_cov_dump u_cov_dump ();
bind bgn_llr bgn_cov_dump u_cov_dump ();
bind bgn_cnu bgn_cov_dump u_cov_dump ();
bind bgn_sch_v2c bgn_cov_dump u_cov_dump ();
bind bgn_sch_vnu bgn_cov_dump u_cov_dump ();
bind bgn_sch_syn bgn_cov_dump u_cov_dump ();
