// Census of rsf_preg instances, checked against the generated injection sites

package rsf_census_pkg;
  string census_path[$];
  int census_width[$];
endpackage

module rsf_preg_census #(
    parameter int WIDTH = 1
) ();
  initial begin
    rsf_census_pkg::census_path.push_back($sformatf("%m"));
    rsf_census_pkg::census_width.push_back(WIDTH);
  end
endmodule

bind rsf_preg rsf_preg_census #(.WIDTH(WIDTH)) u_census ();
