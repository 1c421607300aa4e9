  // same-bank sets across timing applies written right behind a REFSB of subchannel 0 rank 0
  class refset_modes extends apply_modes;

    // the setup phase starts at this falling edge, so the access cycle is the next one
    task automatic apb_write_now(int addr, int data);
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b1;
      s_apb_paddr = addr[`LH_APB_ADDR_W-1:0];
      s_apb_pwdata = data;
      s_apb_pstrb = 4'hf;
      @(negedge clk);
      s_apb_penable = 1'b1;
      do @(posedge clk); while (!s_apb_pready);
      if (s_apb_pslverr) begin
        errors++;
        $display("ERROR APB write %h = %h: PSLVERR", addr, data);
      end
      @(negedge clk);
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    endtask

    // APPLY.TIMING with its access cycle 2 to 4 cycles after the REFSB seen in cycle issued
    task automatic apply_behind_refsb(longint issued, int offset, output longint access);
      access = issued + offset;
      if (offset == 2) apb_write_now(`LH_REG_APPLY, APPLY_TIMING);
      else apb_write_at(`LH_REG_APPLY, APPLY_TIMING, access);
    endtask

    task automatic program_refresh(int control, int refi2);
      bit done;
      apb_set(`LH_REG_REF_CTRL, control);
      apb_set(`LH_REG_T_REFI2, refi2);
      timing_apply(2000, done);
    endtask

    // applies of T_RCD alone, each behind a REFSB of the given index
    task automatic applies_keeping_sets(string name, int index, int count, int settle);
      bit seen;
      bit done;
      longint issued;
      longint access;
      longint cleared_at;
      longint pending_at;
      for (int n = 0; n < count; n++) begin
        apb_set(`LH_REG_T_RCD, (n % 2 == 0) ? 6 : 5);
        wait_refresh(0, 0, 1'b1, index, 4000, seen);
        if (!seen) return;
        issued = refresh_last_at[0][0];
        apply_behind_refsb(issued, 2 + n % 3, access);
        wait_apply(400, done, cleared_at, pending_at);
        wait_refresh(0, 0, 1'b1, -1, 4000, seen);
        $display("%s: REFSB of index %0d in cycle %0d, apply in cycle %0d, next REFSB of index %0d in cycle %0d",
                 test_name(name), index, issued, access, refresh_last_bank[0][0], refresh_last_at[0][0]);
        if (seen && refresh_last_bank[0][0] != index + 1) begin
          errors++;
          $display("ERROR the set in progress at the apply in cycle %0d went on at index %0d, not %0d", access,
                   refresh_last_bank[0][0], index + 1);
        end
        repeat (settle) @(negedge clk);
      end
    endtask

    // the shortest same-bank interval that an apply takes, room for each REFSB of a set and the close of its banks
    task automatic run_ref_set_short();
      program_refresh(ref_ctrl(1, 1, 2, 1), interval_needed());
      repeat (3000) @(negedge clk);
      applies_keeping_sets("ref_set_short", 1, 8, 300);
      repeat (2000) @(negedge clk);
    endtask

    // the reset intervals with each apply behind the REFSB of index 2 of the next set
    task automatic run_ref_set_reset();
      program_refresh(ref_ctrl(1, 1, 2, 1), T_REFI2_RESET);
      repeat (3000) @(negedge clk);
      applies_keeping_sets("ref_set_reset", 2, 24, 0);
      repeat (3000) @(negedge clk);
    endtask

    // Applies into normal mode and into fine granularity without same-bank refresh, each behind a
    // REFSB of index 1 or 2, and each followed by an apply back into same-bank mode. The apply takes
    // place at once, and the rank completes its set, one REFSB per T_RFCSB, before its first REFAB.
    task automatic run_ref_set_leave();
      bit seen;
      bit done;
      longint issued;
      longint access;
      longint cleared_at;
      longint pending_at;
      program_refresh(ref_ctrl(1, 1, 2, 1), T_REFI2_RESET);
      repeat (3000) @(negedge clk);
      for (int n = 0; n < 8; n++) begin
        bit to_normal;
        int index;
        int expected;
        bit refab_seen;
        longint previous;
        to_normal = (n % 2 == 0);
        index = 1 + (n / 2) % 2;
        apb_set(`LH_REG_REF_CTRL, to_normal ? ref_ctrl(0, 0, 2, 1) : ref_ctrl(1, 0, 2, 1));
        wait_refresh(0, 0, 1'b1, index, 4000, seen);
        if (!seen) return;
        issued = refresh_last_at[0][0];
        apply_behind_refsb(issued, 2 + n % 3, access);
        wait_apply(200, done, cleared_at, pending_at);
        if (pending_at >= access + 3) begin
          errors++;
          $display("ERROR TIMING_PENDING still set in cycle %0d after an apply to an idle block in cycle %0d", pending_at,
                   access);
        end
        wait_refresh(0, 0, 1'b0, -1, 8 * T_REFI_RESET, seen);
        if (!seen) return;
        $display("%s: REFSB of index %0d in cycle %0d, apply to FGR %0d SB_EN 0 in cycle %0d, cleared by cycle %0d, first REFAB in cycle %0d",
                 test_name("ref_set_leave"), index, issued, !to_normal, access, cleared_at, refresh_last_at[0][0]);

        // the rest of the set, in order, then the REFAB
        expected = index + 1;
        refab_seen = 1'b0;
        previous = issued;
        foreach (refresh_log[i]) begin
          if (refresh_log[i].sub != 0 || refresh_log[i].rank != 0 || refresh_log[i].at <= issued) continue;
          if (!refresh_log[i].same_bank) begin
            refab_seen = 1'b1;
            break;
          end
          if (refresh_log[i].bank != expected) begin
            errors++;
            $display("ERROR REFSB of index %0d in cycle %0d after the apply in cycle %0d, expected index %0d",
                     refresh_log[i].bank, refresh_log[i].at, access, expected);
          end
          if (refresh_log[i].at - previous > T_RFCSB_RESET + RefreshSlack) begin
            errors++;
            $display("ERROR REFSB of index %0d in cycle %0d, %0d cycles after the last one of its set", refresh_log[i].bank,
                     refresh_log[i].at, refresh_log[i].at - previous);
          end
          previous = refresh_log[i].at;
          expected = refresh_log[i].bank + 1;
        end
        if (refab_seen && expected != 4) begin
          errors++;
          $display("ERROR the first REFAB after the apply in cycle %0d left the set at index %0d", access, expected);
        end

        // back into same-bank mode between two REFAB
        apb_set(`LH_REG_REF_CTRL, ref_ctrl(1, 1, 2, 1));
        repeat (100) @(negedge clk);
        timing_apply(1000, done);
        wait_refresh(0, 0, 1'b1, 3, 4000, seen);
        wait_refresh(0, 0, 1'b1, 3, 4000, seen);
      end
      repeat (3000) @(negedge clk);
    endtask

  endclass
