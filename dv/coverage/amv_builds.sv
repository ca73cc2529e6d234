// Both shipped builds in one model
module amv_builds;

  amv_m2m_top u_m2m ();

  amv_inline_top u_inline ();

endmodule
