// Acquire steps, group table, labels and entry location of one prefix manager.
module esn_pfxmgr_acquire
  import esn_pkg::*;
  import esn_pfx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pfxmgr_acquire_take,  // acquire op, not a check
    input logic pfxmgr_acquire_rebuild,
    input logic pfxmgr_acquire_ipv6,
    input logic [PfxLenW-1:0] pfxmgr_acquire_length,
    input logic [AddrW-1:0] pfxmgr_acquire_prefix,
    input logic [LabelW-1:0] pfxmgr_acquire_label,
    input logic [GroupW-1:0] pfxmgr_acquire_group,
    input logic pfxmgr_acquire_command,  // command start in idle
    input logic pfxmgr_acquire_start,
    input logic pfxmgr_acquire_probe_wait,
    input logic pfxmgr_acquire_decide,
    input logic pfxmgr_acquire_search,
    input logic pfxmgr_acquire_search_wait,
    input logic pfxmgr_acquire_move,
    input logic pfxmgr_acquire_place,
    input esn_pfx_rsp_t pfx_pfxmgr_rsp,
    input logic update_pfxmgr_grant,
    input logic take_pfxmgr_search_done,
    input logic take_pfxmgr_found,
    input logic take_pfxmgr_table,
    input logic [BucketW-1:0] take_pfxmgr_bucket,
    input logic [SlotW-1:0] take_pfxmgr_slot,
    input logic take_pfxmgr_next,
    input logic take_pfxmgr_move_done,
    input logic take_pfxmgr_fill,
    input logic take_pfxmgr_place_done,
    input logic release_pfxmgr_give,
    input logic release_pfxmgr_stash_free,
    input logic [StashW-1:0] release_pfxmgr_entry,
    output esn_pfx_group_t [NumGroups-1:0] acquire_pfxmgr_group_cfg,
    output logic [GroupW-1:0] acquire_pfxmgr_group_found,
    output logic acquire_pfxmgr_group_found_any,
    output logic [GroupW-1:0] acquire_pfxmgr_group_free,
    output logic acquire_pfxmgr_group_free_any,
    output logic [NumLabels-1:0] acquire_pfxmgr_label_free,
    output logic acquire_pfxmgr_label_any,
    output logic [1:0][SlotsPerBucket-1:0] acquire_pfxmgr_probe_free,
    output logic acquire_pfxmgr_probe_table,
    output logic acquire_pfxmgr_heal,
    output logic acquire_pfxmgr_table,
    output logic [BucketW-1:0] acquire_pfxmgr_bucket,
    output logic [SlotW-1:0] acquire_pfxmgr_slot,
    output logic acquire_pfxmgr_room,
    output logic acquire_pfxmgr_hit,
    output logic acquire_pfxmgr_stash,
    output logic [StashW-1:0] acquire_pfxmgr_entry,
    output logic [LabelW-1:0] acquire_pfxmgr_ancestor,
    output logic [StashDepth-1:0] acquire_pfxmgr_stash_used,
    output logic acquire_pfxmgr_path_start,
    output logic acquire_pfxmgr_path_load,
    output logic acquire_pfxmgr_move_start,
    output logic acquire_pfxmgr_place_start,
    output logic acquire_pfxmgr_label_load,
    output logic [LabelW-1:0] acquire_pfxmgr_label,
    output logic acquire_pfxmgr_found,  // the probe found the prefix
    output logic acquire_pfxmgr_fresh_load,
    output logic acquire_pfxmgr_fresh,
    output esn_status_e acquire_pfxmgr_status,  // with the step to done
    output logic acquire_pfxmgr_to_search,
    output logic acquire_pfxmgr_to_search_wait,
    output logic acquire_pfxmgr_to_move,
    output logic acquire_pfxmgr_to_place,
    output logic acquire_pfxmgr_to_count,
    output logic acquire_pfxmgr_to_done
);

  // RESPONSE DECODE
  logic rsp_probe, rsp_read, probe_response;

  assign rsp_probe = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxProbe);
  assign rsp_read = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxRead);
  assign probe_response = pfxmgr_acquire_probe_wait && rsp_probe;

  // GROUP TABLE
  logic group_open;
  logic decide_hit;  // probe hit of the selected group
  logic [LabelW-1:0] ancestor_label, decide_label;

  esn_pfxmgr_group u_group (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pfxmgr_group_ipv6     (pfxmgr_acquire_ipv6),
      .pfxmgr_group_length   (pfxmgr_acquire_length),
      .pfxmgr_group_open     (group_open),
      .pfxmgr_group_sel      (pfxmgr_acquire_group),
      .pfxmgr_group_add      (take_pfxmgr_place_done),
      .pfxmgr_group_remove   (release_pfxmgr_give),
      .pfx_group_hit         (pfx_pfxmgr_rsp.probe_hit),
      .pfx_group_label       (pfx_pfxmgr_rsp.probe_label),
      .group_pfxmgr_cfg      (acquire_pfxmgr_group_cfg),
      .group_pfxmgr_found    (acquire_pfxmgr_group_found),
      .group_pfxmgr_found_any(acquire_pfxmgr_group_found_any),
      .group_pfxmgr_free     (acquire_pfxmgr_group_free),
      .group_pfxmgr_free_any (acquire_pfxmgr_group_free_any),
      .group_pfxmgr_ancestor (ancestor_label),
      .group_pfxmgr_hit      (decide_hit),
      .group_pfxmgr_hit_label(decide_label)
  );

  // LABEL FREE LIST
  logic [LabelW-1:0] label_first;
  logic label_any, label_take;
  logic label_return_q;  // label of a refused path

  esn_pfxmgr_free u_free (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pfxmgr_free_take      (label_take),
      .pfxmgr_free_give      (release_pfxmgr_give || label_return_q),
      .pfxmgr_free_give_label(pfxmgr_acquire_label),
      .free_pfxmgr_first     (label_first),
      .free_pfxmgr_any       (label_any),
      .free_pfxmgr_vector    (acquire_pfxmgr_label_free)
  );

  assign acquire_pfxmgr_label_any = label_any;

  assign group_open = pfxmgr_acquire_start && pfxmgr_acquire_take && (pfxmgr_acquire_length != '0)
      && !acquire_pfxmgr_group_found_any && acquire_pfxmgr_group_free_any && label_any;

  // PROBE DECODE
  logic [StashDepth-1:0] stash_used_q;
  logic [BucketW-1:0] probe_bucket;  // table 1 bucket of the probe
  logic probe_room, probe_table, heal_any;
  logic [SlotW-1:0] probe_slot;
  logic locate_found, locate_stash, locate_table;
  logic [SlotW-1:0] locate_slot;
  logic [StashW-1:0] locate_entry, stash_free, heal_entry;

  esn_pfxmgr_probe u_probe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pfx_pfxmgr_rsp         (pfx_pfxmgr_rsp),
      .pfxmgr_probe_prefix    (pfxmgr_acquire_prefix),
      .pfxmgr_probe_label     (pfxmgr_acquire_label),
      .pfxmgr_probe_group     (pfxmgr_acquire_group),
      .pfxmgr_probe_stash_used(stash_used_q),
      .pfxmgr_probe_hold      (probe_response && !pfxmgr_acquire_rebuild),
      .probe_pfxmgr_free      (acquire_pfxmgr_probe_free),
      .probe_pfxmgr_bucket    (probe_bucket),
      .probe_pfxmgr_room      (probe_room),
      .probe_pfxmgr_table     (probe_table),
      .probe_pfxmgr_slot      (probe_slot),
      .probe_pfxmgr_found     (locate_found),
      .probe_pfxmgr_in_stash  (locate_stash),
      .probe_pfxmgr_at_table  (locate_table),
      .probe_pfxmgr_at_slot   (locate_slot),
      .probe_pfxmgr_at_entry  (locate_entry),
      .probe_pfxmgr_stash_free(stash_free),
      .probe_pfxmgr_heal      (heal_any),
      .probe_pfxmgr_heal_entry(heal_entry)
  );

  assign acquire_pfxmgr_probe_table = probe_table;
  assign acquire_pfxmgr_heal = heal_any;

  // STEPS
  logic search_ends, stash_full, move_refused;

  assign search_ends  = pfxmgr_acquire_search && take_pfxmgr_search_done;
  assign stash_full   = &stash_used_q;

  // A move sequence that ends without a step to the parent has refused its
  // path. The label taken for it goes back a cycle later, from a register,
  // to keep the search tree's cursor off the free list's enables.
  assign move_refused = take_pfxmgr_move_done && !take_pfxmgr_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      label_return_q <= 1'b0;
    end else begin
      label_return_q <= move_refused;
    end
  end

  always_comb begin
    acquire_pfxmgr_label_load = 1'b0;
    acquire_pfxmgr_label = decide_label;
    acquire_pfxmgr_found = 1'b0;
    acquire_pfxmgr_fresh_load = 1'b0;
    acquire_pfxmgr_fresh = 1'b1;
    acquire_pfxmgr_status = StOk;
    acquire_pfxmgr_to_search = 1'b0;
    acquire_pfxmgr_to_search_wait = 1'b0;
    acquire_pfxmgr_to_move = 1'b0;
    acquire_pfxmgr_to_place = 1'b0;
    acquire_pfxmgr_to_count = 1'b0;
    acquire_pfxmgr_to_done = 1'b0;

    // PROBE DECISION
    if (pfxmgr_acquire_decide) begin
      acquire_pfxmgr_label_load = 1'b1;
      if (decide_hit) begin
        acquire_pfxmgr_found = 1'b1;
        acquire_pfxmgr_to_count = pfxmgr_acquire_take;
        acquire_pfxmgr_to_done = !pfxmgr_acquire_take;
      end else if (!label_any) begin
        acquire_pfxmgr_status  = StLabelsFull;
        acquire_pfxmgr_to_done = 1'b1;
      end else if (!probe_room) begin
        acquire_pfxmgr_to_search = 1'b1;
      end else begin
        acquire_pfxmgr_fresh_load = 1'b1;
        if (pfxmgr_acquire_take) begin
          acquire_pfxmgr_label = label_first;
          acquire_pfxmgr_to_place = 1'b1;
        end else begin
          acquire_pfxmgr_to_done = 1'b1;
        end
      end
    end

    // PATH SEARCH
    // The search only reads, so the acquire step finds the same path as
    // the check step did.
    if (search_ends) begin
      acquire_pfxmgr_to_done = 1'b1;
      if (take_pfxmgr_found || !stash_full) begin
        acquire_pfxmgr_fresh_load = 1'b1;
        if (pfxmgr_acquire_take) begin
          acquire_pfxmgr_label_load = 1'b1;
          acquire_pfxmgr_label = label_first;
          acquire_pfxmgr_to_move = take_pfxmgr_found;
          acquire_pfxmgr_to_place = !take_pfxmgr_found;
          acquire_pfxmgr_to_done = 1'b0;
        end
      end else begin
        acquire_pfxmgr_status = StStashFull;
      end
    end else if (pfxmgr_acquire_search && update_pfxmgr_grant) begin
      acquire_pfxmgr_to_search_wait = 1'b1;
    end

    if (pfxmgr_acquire_search_wait && rsp_read) begin
      acquire_pfxmgr_to_search = 1'b1;
    end

    // MOVES AND PLACEMENT
    if (pfxmgr_acquire_move && move_refused) begin
      acquire_pfxmgr_status = StTableError;
      acquire_pfxmgr_fresh_load = 1'b1;
      acquire_pfxmgr_fresh = 1'b0;
      acquire_pfxmgr_to_done = 1'b1;
    end else if (pfxmgr_acquire_move && take_pfxmgr_move_done) begin
      acquire_pfxmgr_to_place = 1'b1;
    end

    if (pfxmgr_acquire_place && take_pfxmgr_place_done) begin
      acquire_pfxmgr_to_count = 1'b1;
    end
  end

  // LABEL TAKE AND SEQUENCE STARTS
  assign label_take = pfxmgr_acquire_take && ((pfxmgr_acquire_decide && !decide_hit && label_any
      && probe_room) || (search_ends && (take_pfxmgr_found || !stash_full)));

  assign acquire_pfxmgr_path_start = pfxmgr_acquire_decide && !decide_hit && label_any
      && !probe_room;
  assign acquire_pfxmgr_path_load = pfxmgr_acquire_search_wait && rsp_read;
  assign acquire_pfxmgr_move_start = label_take && search_ends && take_pfxmgr_found;
  assign acquire_pfxmgr_place_start = (label_take && !acquire_pfxmgr_move_start)
      || (take_pfxmgr_move_done && take_pfxmgr_next);

  // ENTRY LOCATION
  // A heal names its stash entry, a rebuild the location its probe found,
  // and an acquire the home slot, then each destination of its path.
  logic table_q, room_q, hit_q, stash_q;
  logic [BucketW-1:0] bucket_q;
  logic [  SlotW-1:0] slot_q;
  logic [ StashW-1:0] entry_q;
  logic [ LabelW-1:0] ancestor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= 1'b0;
      bucket_q <= '0;
      slot_q <= '0;
      room_q <= 1'b0;
      hit_q <= 1'b0;
      stash_q <= 1'b0;
      entry_q <= '0;
      ancestor_q <= '0;
      stash_used_q <= '0;
    end else begin
      if (pfxmgr_acquire_command && heal_any) begin
        stash_q <= 1'b1;
        entry_q <= heal_entry;
      end

      if (pfxmgr_acquire_start) begin
        stash_q <= 1'b0;
      end

      if (probe_response && pfxmgr_acquire_rebuild) begin
        hit_q <= locate_found;
        stash_q <= locate_stash;
        table_q <= locate_table;
        bucket_q <= pfx_pfxmgr_rsp.bucket[locate_table];
        slot_q <= locate_slot;
        entry_q <= locate_entry;
      end else if (probe_response) begin
        bucket_q <= pfx_pfxmgr_rsp.bucket[0];
      end

      if (pfxmgr_acquire_decide) begin
        hit_q <= decide_hit;
        ancestor_q <= ancestor_label;
        table_q <= probe_table;
        slot_q <= probe_slot;
        room_q <= probe_room;
        if (probe_table) begin
          bucket_q <= probe_bucket;
        end
      end

      // The move sequence leaves the cursor's parent as the next
      // destination, and at the home bucket hands over to the placement.
      if ((search_ends && take_pfxmgr_found && pfxmgr_acquire_take)
          || (pfxmgr_acquire_move && take_pfxmgr_next)) begin
        table_q  <= take_pfxmgr_table;
        bucket_q <= take_pfxmgr_bucket;
        slot_q   <= take_pfxmgr_slot;
      end
      if (search_ends && take_pfxmgr_found && pfxmgr_acquire_take) begin
        room_q <= 1'b1;
      end

      if (pfxmgr_acquire_place && take_pfxmgr_fill) begin
        stash_q <= !room_q;
        entry_q <= stash_free;
      end
      if (pfxmgr_acquire_place && take_pfxmgr_place_done && stash_q) begin
        stash_used_q[entry_q] <= 1'b1;
      end

      if (release_pfxmgr_stash_free) begin
        stash_used_q[release_pfxmgr_entry] <= 1'b0;
      end
    end
  end

  assign acquire_pfxmgr_table = table_q;
  assign acquire_pfxmgr_bucket = bucket_q;
  assign acquire_pfxmgr_slot = slot_q;
  assign acquire_pfxmgr_room = room_q;
  assign acquire_pfxmgr_hit = hit_q;
  assign acquire_pfxmgr_stash = stash_q;
  assign acquire_pfxmgr_entry = entry_q;
  assign acquire_pfxmgr_ancestor = ancestor_q;
  assign acquire_pfxmgr_stash_used = stash_used_q;

endmodule
