// The testbenches keep no coverage file of their own, so the counts are written from a final block,
// while the model that holds them still exists.
module arx_coverage_dump;

  import "DPI-C" function void arx_coverage_write();

  final begin
    arx_coverage_write();
  end

endmodule

// tops of the top-level and unit testbenches
bind arx_top arx_coverage_dump u_arx_coverage_dump ();
bind arx_adapt arx_coverage_dump u_arx_coverage_dump ();
bind arx_cdr arx_coverage_dump u_arx_coverage_dump ();
bind arx_csr arx_coverage_dump u_arx_coverage_dump ();
bind arx_decode arx_coverage_dump u_arx_coverage_dump ();
bind arx_ffe arx_coverage_dump u_arx_coverage_dump ();
bind arx_ingress arx_coverage_dump u_arx_coverage_dump ();
bind arx_mlse arx_coverage_dump u_arx_coverage_dump ();
bind arx_mon arx_coverage_dump u_arx_coverage_dump ();
bind arx_retime arx_coverage_dump u_arx_coverage_dump ();
bind arx_seq arx_coverage_dump u_arx_coverage_dump ();
bind arx_slicer arx_coverage_dump u_arx_coverage_dump ();
