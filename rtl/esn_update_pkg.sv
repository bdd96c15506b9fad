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

  // SEQUENCER STATES
  typedef enum logic [5:0] {
    SeqIdle,
    SeqRead,
    SeqVerify,
    SeqMap,
    SeqPmCheck,
    SeqPmReleaseCheck,
    SeqPmLabelCheck,
    SeqPlace,
    SeqEvictPlace,
    SeqTake,
    SeqPmAcquire,
    SeqPmCover,
    SeqUndoMap,
    SeqPmUndo,
    SeqPass,
    SeqActRead,
    SeqActWait,
    SeqMeta,
    SeqActWrite,
    SeqCountClear,
    SeqCommit,
    SeqDrain,
    SeqDropMap,
    SeqPmRelease,
    SeqWrite,
    SeqCount,
    SeqCountWait,
    SeqShiftStart,
    SeqShiftCheck,
    SeqShiftRead,
    SeqShiftWrite,
    SeqShiftDone,
    SeqStatus,
    SeqRepOpen,
    SeqRepWindow,
    SeqRepNext,
    SeqRepMeta,
    SeqRepLabels,
    SeqRepAcc,
    SeqRepAccWait,
    SeqRepRead,
    SeqRepReadWait,
    SeqRepWrite,
    SeqRepWriteWait,
    SeqHealRead,
    SeqHealWrite,
    SeqHealWait,
    SeqRbScan,
    SeqRbCompare,
    SeqRlScan,
    SeqRlRebuild
  } seq_state_e;

endpackage
