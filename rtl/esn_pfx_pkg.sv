// Operand and response types between a prefix engine and its manager.
package esn_pfx_pkg;
  import esn_pkg::*;

  typedef struct packed {
    logic placeholder;
  } esn_pfx_req_t;

  typedef struct packed {
    logic placeholder;
  } esn_pfx_rsp_t;

endpackage
