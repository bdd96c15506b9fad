// Label, group and bucket management for one prefix engine.
module esn_pfxmgr
  import esn_pkg::*;
  import esn_pfx_pkg::*;
#(
    parameter int unsigned Engine = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          intake_adv,
    input  esn_slot_t     [NumStages-1:0] intake_slot,
    output esn_pfx_req_t                  pfxmgr_pfx_req,
    input  esn_pfx_rsp_t                  pfx_pfxmgr_rsp,
    input  esn_pm_cmd_t                   update_pfxmgr_cmd,
    output esn_pm_sts_t                   pfxmgr_update_sts,
    output esn_slot_req_t                 pfxmgr_update_req,
    input  logic                          update_pfxmgr_grant,
    output logic          [NumLabels-1:0] pfxmgr_bvmem_cover,
    output esn_err_rpt_t                  pfxmgr_scrub_err,
    output logic                          pfxmgr_scrub_drop
);

  localparam logic EngineBit = Engine[0];

  typedef enum logic [3:0] {
    MgIdle,
    MgHealReq,
    MgHealWait,
    MgStart,
    MgProbeReq,
    MgProbeWait,
    MgDecide,
    MgSearchReq,
    MgSearchWait,
    MgMove,
    MgPlace,
    MgRelease,
    MgCount,
    MgScan,
    MgDone
  } esn_pfxmgr_state_e;

  esn_pfxmgr_state_e state_q;

  // COMMAND REGISTER
  esn_pm_op_e op_q;
  logic ipv6_q;
  logic [PfxLenW-1:0] length_q;
  logic [AddrW-1:0] prefix_q;
  logic [LabelW-1:0] cmd_label_q;
  logic [RefCountW-1:0] cmd_count_q;
  logic [LabelW-1:0] label_q;  // label being placed, found, released or rebuilt

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= PmIdle;
      ipv6_q <= 1'b0;
      length_q <= '0;
      prefix_q <= '0;
      cmd_label_q <= '0;
      cmd_count_q <= '0;
    end else if ((state_q == MgIdle) && update_pfxmgr_cmd.start) begin
      op_q <= update_pfxmgr_cmd.op;
      ipv6_q <= update_pfxmgr_cmd.ipv6;
      length_q <= update_pfxmgr_cmd.length;
      prefix_q <= update_pfxmgr_cmd.prefix & pfx_mask(
          update_pfxmgr_cmd.ipv6, update_pfxmgr_cmd.length
      );
      cmd_label_q <= update_pfxmgr_cmd.label;
      cmd_count_q <= update_pfxmgr_cmd.count;
    end
  end

  // RELEASE SEQUENCE OUTPUTS
  // While a release runs, its own location drives the label table and the
  // engine operands. It loads the group register when it reads the location.
  logic release_start, release_busy_q, release_done, release_table, release_stash;
  logic release_row_load, release_label_ce, release_label_we, release_own, release_move;
  logic release_stash_free, release_give, release_group_load;
  esn_status_e release_status;
  esn_slot_req_t release_req;
  logic [BucketW-1:0] release_bucket;
  logic [SlotW-1:0] release_slot;
  logic [StashW-1:0] release_entry;
  logic [LabelW-1:0] release_moved;
  esn_pfx_row_t release_row;
  esn_pfx_label_t release_label_wdata;

  // TAKE OUTPUTS
  logic take_own, take_reloc, take_fill, take_next, move_done, place_done, path_done, path_found;
  logic take_table;
  logic [LabelW-1:0] take_moved;
  logic [BucketW-1:0] take_bucket;
  logic [SlotW-1:0] take_slot;
  esn_slot_req_t take_req;
  esn_pfx_stash_t take_stash_data;
  esn_pfx_row_t row_q;

  // GROUP, LABELS AND ENTRY LOCATION
  logic [GroupW-1:0] group_sel_q;
  esn_pfx_group_t [NumGroups-1:0] group_cfg;
  logic [GroupW-1:0] group_found, group_free;
  logic group_found_any, group_free_any;
  logic [NumLabels-1:0] label_free;
  logic label_any;
  logic [1:0][SlotsPerBucket-1:0] probe_free;
  logic probe_table, heal_any, heal_busy_q;
  logic table_q, room_q, hit_q, stash_sel_q;
  logic [BucketW-1:0] bucket_q;
  logic [SlotW-1:0] slot_q;
  logic [StashW-1:0] entry_q;
  logic [LabelW-1:0] ancestor_q;
  logic [StashDepth-1:0] stash_used_q;

  // ACQUIRE STEPS
  logic path_start, path_load, move_start, place_start;
  logic acquire_label_load, acquire_found, acquire_fresh_load, acquire_fresh;
  logic acquire_to_search, acquire_to_search_wait, acquire_to_move, acquire_to_place;
  logic acquire_to_count, acquire_to_done;
  logic [LabelW-1:0] acquire_label;
  esn_status_e acquire_status;

  // LABEL TABLE
  logic label_ram_ce, label_ram_we, label_own, label_move, label_done;
  logic count_ce, count_we;
  logic [SlotsPerBucket-1:0] label_clear;
  esn_pfx_label_t count_wdata, label_ram_rdata;

  assign label_ram_ce = count_ce || release_label_ce;
  assign label_ram_we = count_we || release_label_we;
  assign label_own = take_own || release_own;
  assign label_move = take_reloc || release_move;

  // LABEL SCRUB
  logic label_scrub, label_scrub_bad;
  logic [LabelW-1:0] label_scrub_row, label_scrub_bad_row;

  // RESULT REGISTERS
  logic fresh_q;
  esn_status_e status_q;
  logic [LabelW-1:0] sts_label_q;

  // RESPONSE DECODE
  logic row_write_s5, write_s4;
  logic rsp_probe;

  assign row_write_s5 = intake_adv && (intake_slot[StageStrideRead].kind == SlotUpdate)
      && (intake_slot[StageStrideRead].uop == UopRowWrite)
      && (intake_slot[StageStrideRead].engine == EngineBit);
  assign write_s4 = intake_adv && (intake_slot[StageLongest].kind == SlotUpdate)
      && (intake_slot[StageLongest].uop == UopPfxWrite)
      && (intake_slot[StageLongest].engine == EngineBit);
  assign rsp_probe = pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxProbe);

  // COVER SCAN
  logic cover_done, cover_error;
  esn_slot_req_t cover_req;

  esn_pfxmgr_cover u_cover (
      .clk                (clk),
      .rst_n              (rst_n),
      .pfxmgr_cover_clear ((state_q == MgStart) && (op_q == PmCover) && (length_q != '0)),
      .pfxmgr_cover_fill  ((state_q == MgStart) && (op_q == PmCover) && (length_q == '0)),
      .pfx_pfxmgr_rsp     (pfx_pfxmgr_rsp),
      .update_pfxmgr_grant(update_pfxmgr_grant),
      .cover_pfxmgr_req   (cover_req),
      .cover_pfxmgr_done  (cover_done),
      .cover_pfxmgr_error (cover_error),
      .cover_pfxmgr_vector(pfxmgr_bvmem_cover)
  );

  // OWNER CHECK AND LOCATION UPDATE
  esn_pfxmgr_label u_label (
      .clk                (clk),
      .rst_n              (rst_n),
      .pfxmgr_label_ce    (label_ram_ce),
      .pfxmgr_label_we    (label_ram_we),
      .pfxmgr_label_addr  (label_scrub ? label_scrub_row : label_q),
      .pfxmgr_label_wdata (release_busy_q ? release_label_wdata : count_wdata),
      .pfxmgr_label_own   (label_own),
      .pfxmgr_label_move  (label_move),
      .pfxmgr_label_row   (row_q),
      .pfxmgr_label_moved (release_busy_q ? release_moved : take_moved),
      .pfxmgr_label_skip  (label_q),
      .pfxmgr_label_free  (label_free),
      .pfxmgr_label_group (group_sel_q),
      .pfxmgr_label_table (release_busy_q ? release_table : table_q),
      .pfxmgr_label_bucket(release_busy_q ? release_bucket : bucket_q),
      .pfxmgr_label_slot  (release_busy_q ? release_slot : slot_q),
      .pfxmgr_label_scrub (label_scrub),
      .label_pfxmgr_rdata (label_ram_rdata),
      .label_pfxmgr_done  (label_done),
      .label_pfxmgr_clear (label_clear),
      .label_pfxmgr_error (label_scrub_bad),
      .label_pfxmgr_label (label_scrub_bad_row)
  );

  // COUNT, ENTRY WRITE AND REBUILD
  logic count_read, count_bad, count_done;
  esn_status_e count_status;

  esn_pfxmgr_count u_count (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pfxmgr_count_add     ((state_q == MgDecide) && acquire_to_count),
      .pfxmgr_count_place   ((state_q == MgPlace) && place_done),
      .pfxmgr_count_rebuild ((state_q == MgProbeWait) && rsp_probe && (op_q == PmRebuild)),
      .pfxmgr_count_value   (cmd_count_q),
      .pfxmgr_count_found   (hit_q),
      .pfxmgr_count_in_stash(stash_sel_q),
      .pfxmgr_count_group   (group_sel_q),
      .pfxmgr_count_table   (table_q),
      .pfxmgr_count_bucket  (bucket_q),
      .pfxmgr_count_slot    (slot_q),
      .pfxmgr_count_entry   (entry_q),
      .label_pfxmgr_rdata   (label_ram_rdata),
      .count_pfxmgr_ce      (count_ce),
      .count_pfxmgr_we      (count_we),
      .count_pfxmgr_wdata   (count_wdata),
      .count_pfxmgr_read    (count_read),
      .count_pfxmgr_bad     (count_bad),
      .count_pfxmgr_done    (count_done),
      .count_pfxmgr_status  (count_status)
  );

  // RELEASE SEQUENCE
  assign release_start = (state_q == MgStart) && ((op_q == PmRelease) || (op_q == PmReleaseCheck))
      && (cmd_label_q != '0) && !label_free[cmd_label_q];

  esn_pfxmgr_release u_release (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .pfxmgr_release_start      (release_start),
      .pfxmgr_release_check      (op_q == PmReleaseCheck),
      .pfxmgr_release_row        (row_q),
      .pfxmgr_release_group      (group_sel_q),
      .pfxmgr_release_stash_used (stash_used_q),
      .pfxmgr_release_write_s4   (write_s4),
      .pfx_pfxmgr_rsp            (pfx_pfxmgr_rsp),
      .update_pfxmgr_grant       (update_pfxmgr_grant),
      .probe_pfxmgr_free         (probe_free),
      .label_pfxmgr_rdata        (label_ram_rdata),
      .label_pfxmgr_done         (label_done),
      .release_pfxmgr_done       (release_done),
      .release_pfxmgr_status     (release_status),
      .release_pfxmgr_req        (release_req),
      .release_pfxmgr_group_load (release_group_load),
      .release_pfxmgr_table      (release_table),
      .release_pfxmgr_bucket     (release_bucket),
      .release_pfxmgr_slot       (release_slot),
      .release_pfxmgr_stash      (release_stash),
      .release_pfxmgr_entry      (release_entry),
      .release_pfxmgr_row_load   (release_row_load),
      .release_pfxmgr_row        (release_row),
      .release_pfxmgr_label_ce   (release_label_ce),
      .release_pfxmgr_label_we   (release_label_we),
      .release_pfxmgr_label_wdata(release_label_wdata),
      .release_pfxmgr_own        (release_own),
      .release_pfxmgr_move       (release_move),
      .release_pfxmgr_moved      (release_moved),
      .release_pfxmgr_stash_free (release_stash_free),
      .release_pfxmgr_give       (release_give)
  );

  // ACQUIRE, GROUPS, LABELS AND ENTRY LOCATION
  // The state register here steps through the acquire as esn_pfxmgr_acquire
  // decides. That module also keeps the location registers of every command.
  esn_pfxmgr_acquire u_acquire (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .pfxmgr_acquire_take           (op_q == PmAcquire),
      .pfxmgr_acquire_rebuild        (op_q == PmRebuild),
      .pfxmgr_acquire_ipv6           (ipv6_q),
      .pfxmgr_acquire_length         (length_q),
      .pfxmgr_acquire_prefix         (prefix_q),
      .pfxmgr_acquire_label          (label_q),
      .pfxmgr_acquire_group          (group_sel_q),
      .pfxmgr_acquire_command        ((state_q == MgIdle) && update_pfxmgr_cmd.start),
      .pfxmgr_acquire_start          (state_q == MgStart),
      .pfxmgr_acquire_probe_wait     (state_q == MgProbeWait),
      .pfxmgr_acquire_decide         (state_q == MgDecide),
      .pfxmgr_acquire_search         (state_q == MgSearchReq),
      .pfxmgr_acquire_search_wait    (state_q == MgSearchWait),
      .pfxmgr_acquire_move           (state_q == MgMove),
      .pfxmgr_acquire_place          (state_q == MgPlace),
      .pfx_pfxmgr_rsp                (pfx_pfxmgr_rsp),
      .update_pfxmgr_grant           (update_pfxmgr_grant),
      .take_pfxmgr_search_done       (path_done),
      .take_pfxmgr_found             (path_found),
      .take_pfxmgr_table             (take_table),
      .take_pfxmgr_bucket            (take_bucket),
      .take_pfxmgr_slot              (take_slot),
      .take_pfxmgr_next              (take_next),
      .take_pfxmgr_move_done         (move_done),
      .take_pfxmgr_fill              (take_fill),
      .take_pfxmgr_place_done        (place_done),
      .release_pfxmgr_give           (release_give),
      .release_pfxmgr_stash_free     ((state_q == MgRelease) && release_stash_free),
      .release_pfxmgr_entry          (release_entry),
      .acquire_pfxmgr_group_cfg      (group_cfg),
      .acquire_pfxmgr_group_found    (group_found),
      .acquire_pfxmgr_group_found_any(group_found_any),
      .acquire_pfxmgr_group_free     (group_free),
      .acquire_pfxmgr_group_free_any (group_free_any),
      .acquire_pfxmgr_label_free     (label_free),
      .acquire_pfxmgr_label_any      (label_any),
      .acquire_pfxmgr_probe_free     (probe_free),
      .acquire_pfxmgr_probe_table    (probe_table),
      .acquire_pfxmgr_heal           (heal_any),
      .acquire_pfxmgr_table          (table_q),
      .acquire_pfxmgr_bucket         (bucket_q),
      .acquire_pfxmgr_slot           (slot_q),
      .acquire_pfxmgr_room           (room_q),
      .acquire_pfxmgr_hit            (hit_q),
      .acquire_pfxmgr_stash          (stash_sel_q),
      .acquire_pfxmgr_entry          (entry_q),
      .acquire_pfxmgr_ancestor       (ancestor_q),
      .acquire_pfxmgr_stash_used     (stash_used_q),
      .acquire_pfxmgr_path_start     (path_start),
      .acquire_pfxmgr_path_load      (path_load),
      .acquire_pfxmgr_move_start     (move_start),
      .acquire_pfxmgr_place_start    (place_start),
      .acquire_pfxmgr_label_load     (acquire_label_load),
      .acquire_pfxmgr_label          (acquire_label),
      .acquire_pfxmgr_found          (acquire_found),
      .acquire_pfxmgr_fresh_load     (acquire_fresh_load),
      .acquire_pfxmgr_fresh          (acquire_fresh),
      .acquire_pfxmgr_status         (acquire_status),
      .acquire_pfxmgr_to_search      (acquire_to_search),
      .acquire_pfxmgr_to_search_wait (acquire_to_search_wait),
      .acquire_pfxmgr_to_move        (acquire_to_move),
      .acquire_pfxmgr_to_place       (acquire_to_place),
      .acquire_pfxmgr_to_count       (acquire_to_count),
      .acquire_pfxmgr_to_done        (acquire_to_done)
  );

  // PATH SEARCH, MOVES AND PLACEMENT
  esn_pfxmgr_take u_take (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pfxmgr_take_search      (path_start),
      .pfxmgr_take_load        (path_load),
      .pfxmgr_take_move        (move_start),
      .pfxmgr_take_place       (place_start),
      .pfxmgr_take_probe_wait  (state_q == MgProbeWait),
      .pfxmgr_take_rebuild     (op_q == PmRebuild),
      .pfxmgr_take_decide_row  ((state_q == MgDecide) && probe_table),
      .pfxmgr_take_room        (room_q),
      .pfxmgr_take_bucket      (bucket_q),
      .pfxmgr_take_slot        (slot_q),
      .pfxmgr_take_group       (group_sel_q),
      .pfxmgr_take_prefix      (prefix_q),
      .pfxmgr_take_label       (label_q),
      .pfxmgr_take_ancestor    (ancestor_q),
      .pfxmgr_take_row_write_s5(row_write_s5),
      .pfxmgr_take_write_s4    (write_s4),
      .pfx_pfxmgr_rsp          (pfx_pfxmgr_rsp),
      .update_pfxmgr_grant     (update_pfxmgr_grant),
      .label_pfxmgr_own        (label_own),
      .label_pfxmgr_done       (label_done),
      .label_pfxmgr_clear      (label_clear),
      .release_take_row_load   (release_row_load),
      .release_take_row        (release_row),
      .take_pfxmgr_row         (row_q),
      .take_pfxmgr_req         (take_req),
      .take_pfxmgr_search_done (path_done),
      .take_pfxmgr_found       (path_found),
      .take_pfxmgr_table       (take_table),
      .take_pfxmgr_bucket      (take_bucket),
      .take_pfxmgr_slot        (take_slot),
      .take_pfxmgr_fill        (take_fill),
      .take_pfxmgr_stash_data  (take_stash_data),
      .take_pfxmgr_own         (take_own),
      .take_pfxmgr_reloc       (take_reloc),
      .take_pfxmgr_moved       (take_moved),
      .take_pfxmgr_next        (take_next),
      .take_pfxmgr_move_done   (move_done),
      .take_pfxmgr_place_done  (place_done)
  );

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MgIdle;
      status_q <= StOk;
      sts_label_q <= '0;
      fresh_q <= 1'b0;
      label_q <= '0;
      group_sel_q <= '0;
      release_busy_q <= 1'b0;
      heal_busy_q <= 1'b0;
    end else begin
      unique case (state_q)
        MgIdle: begin
          if (update_pfxmgr_cmd.start) begin
            state_q <= MgStart;
            if (heal_any) begin
              heal_busy_q <= 1'b1;
              state_q <= MgHealReq;
            end
          end
        end

        // FREE STASH HEAL
        MgHealReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgHealWait;
          end
        end

        MgHealWait: begin
          if (pfx_pfxmgr_rsp.valid && (pfx_pfxmgr_rsp.uop == UopPfxWrite)) begin
            heal_busy_q <= 1'b0;
            state_q <= MgStart;
          end
        end

        MgStart: begin
          status_q <= StOk;
          sts_label_q <= '0;
          fresh_q <= 1'b0;
          state_q <= MgDone;
          unique case (op_q)
            PmCheck, PmAcquire: begin
              if (length_q == '0) begin
                state_q <= MgDone;
              end else if (group_found_any) begin
                group_sel_q <= group_found;
                state_q <= MgProbeReq;
              end else if (!group_free_any) begin
                status_q <= StGroupsFull;
              end else if (!label_any) begin
                status_q <= StLabelsFull;
              end else if (op_q == PmCheck) begin
                fresh_q <= 1'b1;
              end else begin
                group_sel_q <= group_free;
                state_q <= MgProbeReq;
              end
            end
            PmCover: begin
              if (length_q != '0) begin
                state_q <= MgScan;
              end
            end
            PmRelease, PmReleaseCheck: begin
              label_q <= cmd_label_q;
              if (release_start) begin
                release_busy_q <= 1'b1;
                state_q <= MgRelease;
              end
            end
            PmRebuild: begin
              label_q <= cmd_label_q;
              if ((length_q == '0) || (cmd_label_q == '0) || !group_found_any) begin
                status_q <= StMismatch;
              end else begin
                group_sel_q <= group_found;
                state_q <= MgProbeReq;
              end
            end
            default: begin
              state_q <= MgDone;
            end
          endcase
        end

        MgProbeReq: begin
          if (update_pfxmgr_grant) begin
            state_q <= MgProbeWait;
          end
        end

        MgProbeWait: begin
          if (rsp_probe) begin
            state_q <= (op_q == PmRebuild) ? MgCount : MgDecide;
          end
        end

        // ACQUIRE
        MgDecide, MgSearchReq, MgSearchWait, MgMove, MgPlace: begin
          if (acquire_label_load) begin
            label_q <= acquire_label;
          end
          if (acquire_found) begin
            sts_label_q <= acquire_label;
          end
          if (acquire_fresh_load) begin
            fresh_q <= acquire_fresh;
          end
          if (acquire_to_done) begin
            status_q <= acquire_status;
            state_q  <= MgDone;
          end else if (acquire_to_count) begin
            state_q <= MgCount;
          end else if (acquire_to_place) begin
            state_q <= MgPlace;
          end else if (acquire_to_move) begin
            state_q <= MgMove;
          end else if (acquire_to_search_wait) begin
            state_q <= MgSearchWait;
          end else if (acquire_to_search) begin
            state_q <= MgSearchReq;
          end
        end

        // COUNT, ENTRY WRITE AND REBUILD
        MgCount: begin
          if (count_read) begin
            sts_label_q <= label_q;
          end
          if (count_done) begin
            if (count_status != StOk) begin
              status_q <= count_status;
            end
            state_q <= MgDone;
          end
        end

        // RELEASE
        MgRelease: begin
          if (release_group_load) begin
            group_sel_q <= label_ram_rdata.group;
          end
          if (release_done) begin
            status_q <= release_status;
            sts_label_q <= label_q;
            release_busy_q <= 1'b0;
            state_q <= MgDone;
          end
        end

        // COVER SCAN
        MgScan: begin
          if (cover_done) begin
            status_q <= cover_error ? StTableError : StOk;
            state_q  <= MgDone;
          end
        end

        MgDone: begin
          state_q <= MgIdle;
        end

        default: begin
          state_q <= MgIdle;
        end
      endcase
    end
  end

  // SLOT REQUESTS
  always_comb begin
    unique case (state_q)
      MgHealReq: pfxmgr_update_req = slot_req(1'b1, UopPfxWrite, '0);
      MgProbeReq: pfxmgr_update_req = slot_req(1'b1, UopPfxProbe, '0);
      MgSearchReq, MgMove, MgPlace: pfxmgr_update_req = take_req;
      MgRelease: pfxmgr_update_req = release_req;
      MgScan: pfxmgr_update_req = cover_req;
      default: pfxmgr_update_req = '0;
    endcase
    pfxmgr_update_req.engine = EngineBit;
  end

  // ENGINE OPERANDS
  // A release and a heal write zeros to the stash entry they name.
  always_comb begin
    pfxmgr_pfx_req = '0;
    pfxmgr_pfx_req.group_cfg = group_cfg;
    pfxmgr_pfx_req.ipv6 = ipv6_q;
    pfxmgr_pfx_req.length = length_q;
    pfxmgr_pfx_req.prefix = prefix_q;
    pfxmgr_pfx_req.group = group_sel_q;
    pfxmgr_pfx_req.table_sel = release_busy_q ? release_table : table_q;
    pfxmgr_pfx_req.stash = release_busy_q ? release_stash : stash_sel_q;
    pfxmgr_pfx_req.entry = release_busy_q ? release_entry : entry_q;
    pfxmgr_pfx_req.row = row_q;
    pfxmgr_pfx_req.stash_data = (release_busy_q || heal_busy_q) ? '0 : take_stash_data;
  end

  // STATUS
  always_comb begin
    pfxmgr_update_sts = '0;
    pfxmgr_update_sts.busy = (state_q != MgIdle) && (state_q != MgDone);
    pfxmgr_update_sts.done = (state_q == MgDone);
    pfxmgr_update_sts.status = status_q;
    pfxmgr_update_sts.label = sts_label_q;
    pfxmgr_update_sts.fresh = fresh_q;
  end

  // LABEL-TABLE SCRUB AND REPORTS
  logic command_bad;  // a command read its label's entry bad

  assign command_bad = count_bad
      || ((state_q == MgRelease) && release_done && (release_status == StTableError));

  esn_pfxmgr_report #(
      .Engine(Engine)
  ) u_report (
      .clk                  (clk),
      .rst_n                (rst_n),
      .intake_adv           (intake_adv),
      .pfxmgr_report_slot   ((intake_slot[StageKey].kind == SlotIdle) && (state_q == MgIdle)),
      .pfxmgr_report_row    (intake_slot[StageKey].arg[LabelW-1:0]),
      .pfxmgr_report_free   (label_free),
      .pfxmgr_report_command(command_bad),
      .pfxmgr_report_label  (label_q),
      .label_pfxmgr_error   (label_scrub_bad),
      .label_pfxmgr_label   (label_scrub_bad_row),
      .report_pfxmgr_scrub  (label_scrub),
      .report_pfxmgr_row    (label_scrub_row),
      .report_pfxmgr_err    (pfxmgr_scrub_err),
      .report_pfxmgr_drop   (pfxmgr_scrub_drop)
  );

endmodule
