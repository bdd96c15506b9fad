// ERROR LOG REPORTING TESTS

// Entries logged over a number of rounds, each popped when read, so a
// persistent error shows up in every round that follows its report.
task automatic log_rounds(input int unsigned rounds, input int unsigned gap,
                          output logic [31:0] distinct[$]);
  /* verilator no_inline_task */
  logic [31:0] entries[$];
  logic [31:0] all[$];
  /* verilator unroll_disable */
  for (int r = 0; r < rounds; r++) begin
    run_cycles(gap);
    read_log(entries);
    /* verilator unroll_disable */
    foreach (entries[i]) all.push_back(entries[i]);
  end
  log_distinct(all, distinct);
endtask

// Two persistent stride faults at the same row in small strides 0 and 1
// (tables 3 and 4, both 512 rows), each in a column that holds a rule so no
// heal clears it. No key runs, so only the scrub reads the rows. Alone, the
// table 4 fault is logged again after every pop. With the table 3 fault
// beside it, both must still be logged, or the one not logged must be
// counted in ERR_OVERFLOW.
task automatic test_log_same_row();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
  localparam int unsigned Rounds = 4;
  localparam int unsigned Gap = 700;  // more than one scrub pass of 512 idle slots
  int unsigned indices[$];
  int unsigned held[$];
  int unsigned row;
  int unsigned column;
  logic [31:0] entry_low;
  logic [31:0] entry_high;
  logic [31:0] distinct[$];
  logic [31:0] none[$];
  logic [31:0] value;
  bit          seen_low;
  bit          seen_high;

  prot_setup();
  load_plain_rules(6, indices);
  committed_columns(held);
  require(held.size() == indices.size(), $sformatf("%0d committed columns for %0d rules",
                                                   held.size(), indices.size()));
  row = $urandom_range(511, 0);
  column = held[pick(held.size())];
  entry_low = err_word(3, row, column / PartBits);
  entry_high = err_word(4, row, column / PartBits);
  run_cycles(Gap);
  expect_log(none, "before the flips");

  // the table 4 fault alone comes back after each pop
  fault.inject_flip(4, row, column);
  log_rounds(Rounds, Gap, distinct);
  $display("log_same_row: table 4 row %0d column %0d alone, logged%s", row, column,
           log_text(distinct));
  seen_high = 0;
  /* verilator unroll_disable */
  foreach (distinct[i]) seen_high |= distinct[i] == entry_high;
  require(seen_high, $sformatf("table 4 row %0d alone: 0x%08h never logged, log held%s", row,
                               entry_high, log_text(distinct)));

  // the same row of table 3 turns bad as well
  fault.inject_flip(3, row, column);
  run_cycles(Gap);
  read_log(distinct);
  log_rounds(Rounds, Gap, distinct);
  host.read(RegErrOverflow, value);
  $display("log_same_row: tables 3 and 4 row %0d column %0d, logged%s, ERR_OVERFLOW %0d", row,
           column, log_text(distinct), value[15:0]);
  seen_low = 0;
  seen_high = 0;
  /* verilator unroll_disable */
  foreach (distinct[i]) begin
    seen_low |= distinct[i] == entry_low;
    seen_high |= distinct[i] == entry_high;
  end
  require(seen_low, $sformatf("table 3 row %0d: 0x%08h never logged", row, entry_low));
  require(seen_high || value[15:0] != 0,
          $sformatf({"table 4 row %0d: 0x%08h no longer logged over %0d scrub rounds once ",
                     "table 3 row %0d also reads bad, and ERR_OVERFLOW is 0"}, row, entry_high,
                    Rounds, row));
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask

// The same for two parts of one row of small stride 0 (table 3): a column
// that holds a rule in part 0 and a free column in part 1. The part check
// reads the reduced build's macros. Alone, the part 1
// fault is logged and healed. With the part 0 fault in the same row, the
// part 1 fault must still be logged, or the report not logged must be
// counted in ERR_OVERFLOW.
task automatic test_log_same_row_parts();
  /* verilator no_inline_task */
`ifdef ESN_FAULT_INJECT
`ifdef ESN_BUILD_SMALL
  localparam int unsigned Rounds = 4;
  localparam int unsigned Gap = 700;
  int unsigned indices[$];
  int unsigned held[$];
  int unsigned low_held[$];
  int unsigned high_free[$];
  int unsigned row;
  int unsigned held_column;
  int unsigned free_column;
  logic [31:0] entry_low;
  logic [31:0] entry_high;
  logic [31:0] distinct[$];
  logic [31:0] none[$];
  logic [31:0] value;
  bit          seen_low;
  bit          seen_high;

  prot_setup();
  load_plain_rules(6, indices);
  committed_columns(held);
  /* verilator unroll_disable */
  foreach (held[i]) if (held[i] < PartBits) low_held.push_back(held[i]);
  /* verilator unroll_disable */
  for (int c = PartBits; c < 2 * PartBits; c++) if (!column_held(held, c)) high_free.push_back(c);
  require(low_held.size() > 0 && high_free.size() > 0,
          "no rule in part 0 or no free column in part 1");
  row = $urandom_range(511, 0);
  held_column = low_held[pick(low_held.size())];
  free_column = high_free[pick(high_free.size())];
  entry_low = err_word(3, row, 0);
  entry_high = err_word(3, row, 1);
  run_cycles(Gap);
  expect_log(none, "before the flips");

  // the part 1 fault alone is logged, then healed
  fault.inject_flip(3, row, free_column);
  log_rounds(Rounds, Gap, distinct);
  $display("log_same_row_parts: row %0d free column %0d alone, logged%s", row, free_column,
           log_text(distinct));
  require(distinct.size() == 1 && distinct[0] == entry_high,
          $sformatf("row %0d part 1 alone: log held%s, expected 0x%08h", row, log_text(distinct),
                    entry_high));
  log_rounds(2, Gap, distinct);
  require(distinct.size() == 0 && !fault.small0_part_bad(row, 1),
          $sformatf("row %0d part 1 not healed, log held%s", row, log_text(distinct)));

  // part 0 turns bad in a column with a rule, then part 1 again in a free one
  fault.inject_flip(3, row, held_column);
  run_cycles(Gap);
  read_log(distinct);
  fault.inject_flip(3, row, free_column);
  log_rounds(Rounds, Gap, distinct);
  host.read(RegErrOverflow, value);
  $display("log_same_row_parts: row %0d held column %0d and free column %0d, logged%s, ERR_OVERFLOW %0d",
           row, held_column, free_column, log_text(distinct), value[15:0]);
  seen_low = 0;
  seen_high = 0;
  /* verilator unroll_disable */
  foreach (distinct[i]) begin
    seen_low |= distinct[i] == entry_low;
    seen_high |= distinct[i] == entry_high;
  end
  require(seen_low, $sformatf("row %0d part 0: 0x%08h never logged", row, entry_low));
  require(seen_high || value[15:0] != 0,
          $sformatf({"row %0d part 1: 0x%08h not logged over %0d scrub rounds while part 0 ",
                     "of the row reads bad, ERR_OVERFLOW is 0, and the part %s"}, row,
                    entry_high, Rounds,
                    fault.small0_part_bad(row, 1) ? "still reads bad" : "was healed"));
  pass();
`else
  $display("TEST SKIPPED");
  $finish;
`endif
`else
  $display("TEST SKIPPED");
  $finish;
`endif
endtask
