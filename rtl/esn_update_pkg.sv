// Types shared by the update engine's own modules.
package esn_update_pkg;
  import esn_pkg::*;

  // RULE TABLE ENTRY
  typedef struct packed {
    logic                              valid;
    logic [ColW-1:0]                   column;
    logic [NumEngines-1:0][LabelW-1:0] label;
    logic [EthCodeW-1:0]               eth_code;
    logic                              eth_any;
    logic [ProtoCodeW-1:0]             proto_code;
    logic                              proto_any;
    logic [PrioW-1:0]                  prio;
    logic                              mac;
  } rule_entry_t;

endpackage
