// Records the path of the macro model it is bound into.
module pfc_ram_census;

  initial begin
    pfc_ram_census_pkg::record($sformatf("%m"));
  end

endmodule
