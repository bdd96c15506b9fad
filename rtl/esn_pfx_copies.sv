// Copy pick of the manager's bucket reads and copy heal of one prefix engine.
module esn_pfx_copies
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   intake_adv,
    input  logic                                                   response_load_s3,
    input  logic                                                   response_valid_q,
    input  esn_pfx_rsp_t                                           response_q,
    input  logic           [$clog2(NumGroups)-1:0]                 group_s3,
    input  esn_pfx_row_t   [        NumCopies-1:0][ NumTables-1:0] row_s3,
    input  logic           [        NumCopies-1:0][NumEntries-1:0] entry_hit_s3,
    input  logic           [        NumCopies-1:0][NumEntries-1:0] entry_cover_s3,
    input  logic           [        NumCopies-1:0][NumEntries-1:0] entry_error_s3,
    input  logic           [       StashDepth-1:0]                 stash_error_s3,
    input  logic           [        NumGroups-1:0]                 stash_group_hit_s3,
    input  logic           [        NumGroups-1:0][    LabelW-1:0] stash_group_label_s3,
    input  esn_pfx_stash_t [       StashDepth-1:0]                 stash_q,
    input  logic                                                   heal_read_s3,
    input  logic                                                   heal_write_s2,
    input  logic           [             GroupW:0]                 heal_table,
    input  logic           [            SlotW-1:0]                 heal_slot,
    output esn_pfx_row_t   [        NumCopies-1:0]                 heal_wdata_s2,
    output esn_heal_sts_t                                          pfx_update_heal_sts,
    output esn_pfx_rsp_t                                           pfx_pfxmgr_rsp
);

  localparam int unsigned TableIndexW = $clog2(NumTables);

  // first copy whose part reads good, copy 0 when none does
  function automatic logic [NumCopies-1:0] first_good(input logic [NumCopies-1:0] error);
    logic [NumCopies-1:0] select;
    select = NumCopies'(1);
    for (int copy = NumCopies - 1; copy >= 0; copy--) begin
      if (!error[copy]) begin
        select = NumCopies'(1) << copy;
      end
    end
    return select;
  endfunction

  // COPY REGISTER
  // Stage 3 registers what every copy read, with the parity of each slot.
  // The pick is made from these flops in the cycle of the response, so the
  // parity trees and the copy select never share the cycle of the macro
  // read.
  typedef struct packed {
    esn_pfx_row_t [1:0]                row;
    logic [1:0][SlotsPerBucket-1:0]    row_error;
    logic [NumEntries-1:0][LabelW-1:0] entry_label;
    logic [NumEntries-1:0]             entry_hit;
    logic [NumEntries-1:0]             entry_cover;
    logic [NumEntries-1:0]             entry_error;
  } copy_read_t;

  copy_read_t [NumCopies-1:0] copy_read_s3, copy_read_q;
  logic [NumGroups-1:0] stash_hit_q;
  logic [NumGroups-1:0][LabelW-1:0] stash_label_q;
  logic error_s3, error_q;

  always_comb begin
    for (int copy = 0; copy < NumCopies; copy++) begin
      for (int table_sel = 0; table_sel < 2; table_sel++) begin
        copy_read_s3[copy].row[table_sel] = row_s3[copy][{group_s3, 1'(table_sel)}];
        for (int slot = 0; slot < SlotsPerBucket; slot++) begin
          copy_read_s3[copy].row_error[table_sel][slot] =
              entry_error_s3[copy][{group_s3, 1'(table_sel)}*SlotsPerBucket+slot];
        end
      end
      for (int entry = 0; entry < NumEntries; entry++) begin
        copy_read_s3[copy].entry_label[entry] =
            row_s3[copy][entry/SlotsPerBucket][entry%SlotsPerBucket].label;
      end
      copy_read_s3[copy].entry_hit   = entry_hit_s3[copy];
      copy_read_s3[copy].entry_cover = entry_cover_s3[copy];
      copy_read_s3[copy].entry_error = entry_error_s3[copy];
    end
  end

  // An op reads an error only where a slot is bad in every copy.
  always_comb begin
    logic [NumEntries-1:0] every_copy_bad;
    every_copy_bad = '1;
    for (int copy = 0; copy < NumCopies; copy++) begin
      every_copy_bad &= entry_error_s3[copy];
    end
    error_s3 = (|every_copy_bad) || (|stash_error_s3);
  end

  always_ff @(posedge clk) begin
    if (response_load_s3) begin
      copy_read_q   <= copy_read_s3;
      stash_hit_q   <= stash_group_hit_s3;
      stash_label_q <= stash_group_label_s3;
      error_q       <= error_s3;
    end
  end

  // PICK
  esn_pfx_rsp_t picked;
  logic [NumEntries-1:0] picked_hit;

  always_comb begin
    picked = response_q;
    picked.valid = response_valid_q;
    picked.error = error_q;
    for (int table_sel = 0; table_sel < 2; table_sel++) begin
      for (int slot = 0; slot < SlotsPerBucket; slot++) begin
        logic [NumCopies-1:0] slot_error, select;
        for (int copy = 0; copy < NumCopies; copy++) begin
          slot_error[copy] = copy_read_q[copy].row_error[table_sel][slot];
        end
        select = first_good(slot_error);
        picked.row[table_sel][slot] = '0;
        for (int copy = 0; copy < NumCopies; copy++) begin
          picked.row[table_sel][slot] |= select[copy] ? copy_read_q[copy].row[table_sel][slot] : '0;
        end
      end
    end
    for (int entry = 0; entry < NumEntries; entry++) begin
      logic [NumCopies-1:0] entry_error, select;
      for (int copy = 0; copy < NumCopies; copy++) begin
        entry_error[copy] = copy_read_q[copy].entry_error[entry];
      end
      select = first_good(entry_error);
      picked.entry_label[entry] = '0;
      picked.entry_cover[entry] = 1'b0;
      picked_hit[entry] = 1'b0;
      for (int copy = 0; copy < NumCopies; copy++) begin
        picked.entry_label[entry] |= select[copy] ? copy_read_q[copy].entry_label[entry] : '0;
        picked.entry_cover[entry] |= select[copy] && copy_read_q[copy].entry_cover[entry];
        picked_hit[entry] |= select[copy] && copy_read_q[copy].entry_hit[entry];
      end
      picked.entry_error[entry] = &entry_error;
    end
  end

  // PROBE HITS
  // The group hits are taken from the picked slots in the response cycle and
  // registered, because the manager reads them only in the cycle after.
  logic [NumGroups-1:0] group_hit;
  logic [NumGroups-1:0][LabelW-1:0] group_label;
  logic [NumGroups-1:0] probe_hit_q;
  logic [NumGroups-1:0][LabelW-1:0] probe_label_q;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      group_hit[group]   = stash_hit_q[group];
      group_label[group] = stash_label_q[group];
      for (int slot = 0; slot < 2 * SlotsPerBucket; slot++) begin
        group_hit[group] |= picked_hit[group*2*SlotsPerBucket+slot];
        group_label[group] |= picked_hit[group*2*SlotsPerBucket+slot]
            ? picked.entry_label[group*2*SlotsPerBucket+slot] : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_hit_q   <= '0;
      probe_label_q <= '0;
    end else if (response_valid_q && (response_q.uop == UopPfxProbe)) begin
      probe_hit_q   <= group_hit;
      probe_label_q <= group_label;
    end
  end

  always_comb begin
    pfx_pfxmgr_rsp = picked;
    pfx_pfxmgr_rsp.group_hit = group_hit;
    pfx_pfxmgr_rsp.group_label = group_label;
    pfx_pfxmgr_rsp.probe_hit = probe_hit_q;
    pfx_pfxmgr_rsp.probe_label = probe_label_q;
    pfx_pfxmgr_rsp.stash = stash_q;
  end

  // HEAL BUFFER
  // A heal read keeps the target row of every copy with its slot parities.
  // The update engine sends no other bucket write of the engine before the
  // heal write, so the row is still as read when the write comes.
  logic [TableIndexW-1:0] heal_index;
  esn_pfx_row_t [NumCopies-1:0] heal_row_q;
  logic [NumCopies-1:0][SlotsPerBucket-1:0] heal_error_q;

  assign heal_index = heal_table[TableIndexW-1:0];

  always_ff @(posedge clk) begin
    if (intake_adv && heal_read_s3) begin
      for (int copy = 0; copy < NumCopies; copy++) begin
        heal_row_q[copy] <= row_s3[copy][heal_index];
        for (int slot = 0; slot < SlotsPerBucket; slot++) begin
          heal_error_q[copy][slot] <= entry_error_s3[copy][heal_index*SlotsPerBucket+slot];
        end
      end
    end
  end

  // HEAL WRITE
  // Each slot is written from the first copy that read it good. A slot that
  // read bad in every copy is written back as each copy read it, so no bad
  // slot moves to another copy.
  logic [SlotsPerBucket-1:0] slot_any_good, slot_any_bad;

  always_comb begin
    for (int slot = 0; slot < SlotsPerBucket; slot++) begin
      logic [NumCopies-1:0] slot_error, select;
      esn_pfx_slot_t good_entry;
      for (int copy = 0; copy < NumCopies; copy++) begin
        slot_error[copy] = heal_error_q[copy][slot];
      end
      select = first_good(slot_error);
      slot_any_good[slot] = !(&slot_error);
      slot_any_bad[slot] = |slot_error;
      good_entry = '0;
      for (int copy = 0; copy < NumCopies; copy++) begin
        good_entry |= select[copy] ? heal_row_q[copy][slot] : '0;
      end
      for (int copy = 0; copy < NumCopies; copy++) begin
        heal_wdata_s2[copy][slot] = slot_any_good[slot] ? good_entry : heal_row_q[copy][slot];
      end
    end
  end

  // HEAL STATUS
  // Registered, so that no path runs from the posted target to the update
  // engine within one cycle. The engine takes the status a cycle after the
  // write, long before the next heal.
  esn_heal_sts_t heal_sts;

  always_comb begin
    heal_sts = '0;
    heal_sts.valid = intake_adv && heal_write_s2;
    heal_sts.healed = heal_sts.valid && (|(slot_any_good & slot_any_bad));
    heal_sts.unhealed = heal_sts.valid && !slot_any_good[heal_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pfx_update_heal_sts <= '0;
    end else begin
      pfx_update_heal_sts <= heal_sts;
    end
  end

  // A reduced build has fewer tables than the row field can name.
  if (TableIndexW <= GroupW) begin : g_unused_table
    logic unused_table_bits;

    assign unused_table_bits = ^heal_table[GroupW:TableIndexW];
  end

endmodule
