package knp_tb_ras_pkg;

  import knp_pkg::*;
  import knp_tb_pkg::*;
  import knp_ref_ras_pkg::*;

  localparam int unsigned NOTE_LIMIT = 10;

  // return and indirect-jump outcomes of the committed stream against the stack model
  class knp_tb_ras_check;
    knp_ref_ras model;
    logic enabled;
    string figure;
    logic [63:0] warm_pc;
    logic warm;
    longint unsigned max_mispredicts;
    int unsigned wrong_path_pushes;
    logic limit_set;
    logic [63:0] ind_pc;
    longint unsigned ind_warm;
    logic ind_check;
    int unsigned site_returns[logic [63:0]];
    logic [63:0] ind_follow[logic [63:0]];
    logic [63:0] ind_last;
    // direct jumps and branches whose targets lie in the next or previous 2 MiB region, each a
    // 32-bit instruction named by a far_site_N label of the program
    longint unsigned far_execs[logic [63:0]];
    longint unsigned far_min_execs;
    int unsigned far_sites;

    longint unsigned returns;
    longint unsigned returns_warm;
    longint unsigned mispredicts;
    longint unsigned mispredicts_warm;
    longint unsigned not_taken_warm;
    longint unsigned cold_warm;
    longint unsigned empty_warm;
    longint unsigned right;
    longint unsigned right_missed;
    longint unsigned right_unseen;
    longint unsigned wrong;
    longint unsigned wrong_predicted;
    longint unsigned unsure;
    longint unsigned unsure_mispredicted;
    longint unsigned ind_seen;
    longint unsigned ind_counted;
    longint unsigned ind_wrong;
    longint unsigned ind_expected;
    longint unsigned far_overrides;
    longint unsigned far_overrides_warm;
    longint unsigned far_mispredicts_warm;
    int unsigned notes;

    // stack state that the checkpoint of the pending redirect restores
    int unsigned redirect_tos;
    logic redirect_pushed;
    longint unsigned out_of_order_repairs;

    function new();
      model = new();
      enabled = $value$plusargs("ras_figure=%s", figure);
      warm_pc = plusarg_hex("ras_warm", '0);
      limit_set = $value$plusargs("ras_max_mispredicts=%d", max_mispredicts);
      wrong_path_pushes = int'(plusarg_num("ras_wrong_path_pushes", 0));
      ind_pc = plusarg_hex("ind_pc", '0);
      ind_warm = plusarg_num("ind_warm", 0);
      ind_check = $test$plusargs("ind_check");
      for (int i = 0; plusarg_hex($sformatf("far_site_%0d", i), '0) != '0; i++) begin
        far_execs[plusarg_hex($sformatf("far_site_%0d", i), '0)] = 0;
      end
      far_min_execs = plusarg_num("min_far_site_execs", 1);
      far_sites = int'(plusarg_num("far_sites", 0));
      returns = 0;
      returns_warm = 0;
      mispredicts = 0;
      mispredicts_warm = 0;
      not_taken_warm = 0;
      cold_warm = 0;
      empty_warm = 0;
      right = 0;
      right_missed = 0;
      right_unseen = 0;
      wrong = 0;
      wrong_predicted = 0;
      unsure = 0;
      unsure_mispredicted = 0;
      ind_seen = 0;
      ind_counted = 0;
      ind_wrong = 0;
      ind_expected = 0;
      far_overrides = 0;
      far_overrides_warm = 0;
      far_mispredicts_warm = 0;
      notes = 0;
      redirect_tos = 0;
      redirect_pushed = 1'b0;
      out_of_order_repairs = 0;
      restart();
    endfunction

    // reset of the front end: the stack is empty again and the program starts over
    function void restart();
      model.clear();
      site_returns.delete();
      ind_follow.delete();
      ind_last = '0;
      warm = (warm_pc == '0);
    endfunction

    function void note(string message);
      if (notes < NOTE_LIMIT) $display("ras cycle %0d: %s", cycle, message);
      notes++;
    endfunction

    // one correct-path micro-op; last is its last instruction, redirect is set when
    // the back end redirects from it, and mispredict when that is a mispredict
    function void retire(logic [63:0] first_pc, knp_tb_rec_t last, knp_cfi_e cfi, logic pred_taken,
                         logic [63:0] implied, logic redirect, logic mispredict);
      if (!enabled) return;
      if (first_pc == warm_pc || last.pc == warm_pc) warm = 1'b1;
      if (redirect) begin
        redirect_tos = model.tos;
        redirect_pushed = cfi == CFI_CALL || cfi == CFI_CALL_IND;
      end

      if (cfi == CFI_CALL || cfi == CFI_CALL_IND) model.push(last.pc + 64'(inst_bytes(last.raw)));

      if (ind_pc != '0 && last.pc == ind_pc) begin
        ind_seen++;
        if (ind_seen > ind_warm) begin
          ind_counted++;
          if (implied != last.next_pc) ind_wrong++;
          // the target model expects the target that last followed the previous target
          if (!ind_follow.exists(ind_last) || ind_follow[ind_last] != last.next_pc) ind_expected++;
        end
        ind_follow[ind_last] = last.next_pc;
        ind_last = last.next_pc;
      end

      if (warm && far_execs.exists(last.pc)) begin
        far_execs[last.pc]++;
        if (mispredict) begin
          far_mispredicts_warm++;
          note($sformatf("far site %h to %h mispredicted after warm-up", last.pc, last.next_pc));
        end
      end

      if (cfi == CFI_RET) check_return(last, pred_taken, implied, mispredict);
      if (redirect) model.wrong_path(wrong_path_pushes);
    endfunction

    // Younger redirects went ahead of the pending one, and their wrong paths may have popped
    // below its checkpoint and pushed there. The older redirect restores the checkpoint's top
    // slot and applies its own push, so only those slots stay sure.
    function void out_of_order();
      if (!enabled) return;
      out_of_order_repairs++;
      model.repair_top_only(redirect_tos, redirect_pushed);
    endfunction

    // a committed block that a taken override at predecode ended, by the end parcel's address
    function void predecode_override(logic [63:0] parcel);
      if (!enabled || !far_execs.exists(parcel - 64'd2)) return;
      far_overrides++;
      if (!warm) return;
      far_overrides_warm++;
      note($sformatf("far site %h overridden at predecode after warm-up", parcel - 64'd2));
    endfunction

    function void check_return(knp_tb_rec_t last, logic pred_taken, logic [63:0] implied,
                               logic mispredict);
      knp_ras_outcome_e outcome;
      logic [63:0] predicted;
      logic cold;
      outcome = model.pop(last.next_pc, predicted);
      cold = !site_returns.exists(last.pc);
      if (cold) site_returns[last.pc] = 0;
      site_returns[last.pc]++;
      returns++;
      if (mispredict) mispredicts++;
      if (!warm) return;

      returns_warm++;
      if (mispredict) mispredicts_warm++;
      if (mispredict && !pred_taken) not_taken_warm++;

      // the btb cannot know a return site before its first commit
      if (cold) begin
        cold_warm++;
        return;
      end
      unique case (outcome)
        RAS_RIGHT: begin
          right++;
          // a return that no btb entry identifies never reaches the stack
          if (mispredict && !pred_taken) begin
            right_unseen++;
            note($sformatf(
                 "return at %h to %h not predicted taken, the stack holds the target",
                 last.pc,
                 last.next_pc
                 ));
          end else if (mispredict) begin
            right_missed++;
            note($sformatf(
                 "return at %h to %h predicted %h, the stack holds the target",
                 last.pc,
                 last.next_pc,
                 implied
                 ));
          end
        end
        RAS_WRONG: begin
          wrong++;
          if (!mispredict) begin
            wrong_predicted++;
            note(
                $sformatf(
                "return at %h to %h predicted, the stack holds %h", last.pc, last.next_pc, predicted
                ));
          end
        end
        RAS_UNSURE: begin
          unsure++;
          if (mispredict) unsure_mispredicted++;
        end
        default: empty_warm++;
      endcase
    endfunction

    function logic cover_at_least(string name, longint unsigned count, string knob);
      longint unsigned wanted;
      wanted = plusarg_num(knob, 0);
      if (count >= wanted) return 1'b1;
      $display("FAIL cover point %s: %0d, at least %0d expected", name, count, wanted);
      return 1'b0;
    endfunction

    function logic report();
      logic pass;
      pass = 1'b1;
      if (!enabled) return pass;
      $display(
          "ras: %0d returns, %0d mispredicted; after warm-up %0d returns, %0d mispredicted (%0d not predicted taken), %0d first at their site, %0d with an empty entry",
          returns, mispredicts, returns_warm, mispredicts_warm, not_taken_warm, cold_warm,
          empty_warm);
      $display(
          "ras: stack right for %0d, %0d of them predicted wrong and %0d not predicted taken; stack wrong for %0d, %0d of them predicted; %0d pushes, %0d onto a full stack",
          right, right_missed, right_unseen, wrong, wrong_predicted, model.pushes, model.overflows);
      $display("ras: entry unsure after a long wrong path for %0d, %0d of them mispredicted",
               unsure, unsure_mispredicted);
      if (out_of_order_repairs != 0)
        $display(
            "ras: %0d repairs after younger redirects, every slot but the restored ones unsure",
            out_of_order_repairs
        );
      $display("FIGURE %s_return_mispredicts %0d %s", figure, mispredicts_warm,
               limit_set ? $sformatf("%0d", max_mispredicts) : "-");
      if (warm_pc != '0 && returns_warm == 0) begin
        $display("FAIL ras: no return after the warm-up label %h", warm_pc);
        pass = 1'b0;
      end
      if (limit_set && mispredicts_warm > max_mispredicts) begin
        $display("FAIL ras: %0d return mispredicts after warm-up, at most %0d allowed",
                 mispredicts_warm, max_mispredicts);
        pass = 1'b0;
      end
      if (right_missed != 0) begin
        $display("FAIL ras: %0d returns predicted wrong while the stack model holds their target",
                 right_missed);
        pass = 1'b0;
      end
      if (wrong_predicted != 0) begin
        $display("FAIL ras: %0d returns predicted while the stack model holds another address",
                 wrong_predicted);
        pass = 1'b0;
      end
      pass &= cover_at_least("returns the stack predicts", right, "min_ras_right");
      pass &= cover_at_least("returns the stack mispredicts", wrong, "min_ras_wrong");
      pass &= cover_at_least(
          "mispredicted returns with an overwritten or unsure entry",
          (wrong - wrong_predicted) + unsure_mispredicted,
          "min_ras_deep_mispredicts"
      );
      pass &= cover_at_least("pushes onto a full stack", model.overflows, "min_ras_overflows");
      if (far_execs.size() != far_sites) begin
        $display("FAIL %s: %0d far sites found in the program, %0d expected", figure,
                 far_execs.size(), far_sites);
        pass = 1'b0;
      end
      if (far_execs.size() != 0) begin
        $display("%s: %0d far sites, %0d predecode overrides at them, %0d after warm-up", figure,
                 far_execs.size(), far_overrides, far_overrides_warm);
        $display("FIGURE %s_far_site_overrides %0d 0", figure, far_overrides_warm);
        $display("FIGURE %s_far_site_mispredicts %0d 0", figure, far_mispredicts_warm);
        if (far_overrides_warm != 0) begin
          $display("FAIL %s: %0d predecode overrides at far sites after warm-up", figure,
                   far_overrides_warm);
          pass = 1'b0;
        end
        if (far_mispredicts_warm != 0) begin
          $display("FAIL %s: %0d mispredicts at far sites after warm-up", figure,
                   far_mispredicts_warm);
          pass = 1'b0;
        end
        foreach (far_execs[site]) begin
          if (far_execs[site] < far_min_execs) begin
            $display("FAIL %s: far site %h ran %0d times after warm-up, at least %0d expected",
                     figure, site, far_execs[site], far_min_execs);
            pass = 1'b0;
          end
        end
      end
      if (ind_pc != '0) begin
        if (ind_counted == 0) begin
          $display("FAIL %s: no execution of the indirect jump at %h after %0d of warm-up", figure,
                   ind_pc, ind_warm);
          pass = 1'b0;
        end else begin
          $display("FIGURE %s_indirect_accuracy %.4f -", figure,
                   real'(ind_counted - ind_wrong) / real'(ind_counted));
          $display("%s: indirect jump at %h, %0d executions, %0d after warm-up, %0d mispredicted",
                   figure, ind_pc, ind_seen, ind_counted, ind_wrong);
          if (ind_check) begin
            $display("FIGURE %s_indirect_mispredicts %0d %0d", figure, ind_wrong, ind_expected);
            if (ind_wrong > ind_expected) begin
              $display(
                  "FAIL %s: %0d indirect jumps at %h predicted wrong, the target model expects %0d",
                  figure, ind_wrong, ind_pc, ind_expected);
              pass = 1'b0;
            end
          end
        end
      end
      return pass;
    endfunction
  endclass

endpackage
