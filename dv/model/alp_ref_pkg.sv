// Translation reference model
package alp_ref_pkg;
  import alp_pkg::*;

  // Structs are passed whole and read in part, and a file holds a class with
  // its small helper classes, so these two lint rules are waived here.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  `include "alp_ref_types.svh"
  `include "alp_mem_image.svh"
  `include "alp_pt_builder.svh"
  `include "alp_tag_builder.svh"
  `include "alp_ref_model.svh"
  `include "alp_inv_tracker.svh"

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
