current_design $::env(DESIGN_NAME)

set clock_period 2604
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# port budgets as fractions of the period
# the back end gets 30% in both directions, as the budgets of the architecture
# assume. AXI, walker and APB partners register both sides of their links, so
# 20% covers their clock-to-output and the wire. The reset comes from a
# synchronizer flop outside the block and gets the same 20%. The boot address
# is static but feeds the next-PC mux beside the redirect target, so it is
# held to the back-end figure. Every minimum delay is 5%, the shortest
# clock-to-output of a partner flop.
set backend_fraction 0.30
set link_fraction 0.20
set hold_fraction 0.05

set backend_patterns {i_boot_addr* i_redirect* i_commit_valid i_commit* i_csr* i_uop_ready
  o_commit_ready o_uop*}
set link_patterns {i_rst_n i_axi_* i_ptw_* i_apb_* o_axi_* o_ptw_* o_apb_*
  i_psel i_penable i_pwrite i_paddr* i_pwdata* o_prdata* o_pready o_pslverr}

proc matching_ports {patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

proc other_ports {ports taken} {
  set names {}
  foreach port $taken {
    dict set names [get_full_name $port] 1
  }
  set others {}
  foreach port $ports {
    set name [get_full_name $port]
    if {$name != "i_clk" && ![dict exists $names $name]} {
      lappend others $port
    }
  }
  return $others
}

proc split_ports {ports} {
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] == "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  return [list $inputs $outputs]
}

proc set_port_budget {ports fraction {clock core_clock}} {
  global clock_period hold_fraction
  lassign [split_ports $ports] inputs outputs
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {$clock_period * $fraction}] -clock $clock $inputs
    set_input_delay -min [expr {$clock_period * $hold_fraction}] -clock $clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$clock_period * $fraction}] -clock $clock $outputs
    set_output_delay -min [expr {$clock_period * $hold_fraction}] -clock $clock $outputs
  }
}

set backend_ports [matching_ports $backend_patterns]
set link_ports [matching_ports $link_patterns]

# whole design
if {$::env(DESIGN_NAME) == "knp_ifu"} {
  set unit_ports [other_ports [concat [all_inputs] [all_outputs]] \
    [concat $backend_ports $link_ports]]
  set_port_budget $backend_ports $backend_fraction
  set_port_budget $link_ports $link_fraction
  set_port_budget $unit_ports 0.40
} else {
  # I/O clock of a unit alone
  # In the joined design the flop that launches or captures a unit's port
  # sits on the same clock tree as the unit's own flops. The trees of the
  # unit layouts reach their flops 190 ps to 330 ps after the clock port at
  # the slow corner, so the partner flops are placed at the middle of that
  # span on a virtual clock. Before clock tree synthesis the core clock
  # carries the same ideal latency, which leaves the synthesis timing of
  # every port as it was.
  set io_latency 260
  create_clock -name io_clock -period $clock_period
  set_clock_latency -source $io_latency [get_clocks io_clock]
  set_clock_latency $io_latency [get_clocks core_clock]

  # unit port budgets from the joined timing
  # Each row gives a unit, a port and a time in ps: the input delay of an
  # input, or the time by which an output must be valid, so that its output
  # delay is the period less that time. The reason is the chain of units on
  # the worst path through the port in the joined netlist of make synth, and
  # that path's slack. A boundary crossed by such a path costs 50 ps of wire,
  # so an input is budgeted 50 ps after the output that drives it, and the
  # two sides of every boundary leave the wire its 50 ps out of the period.
  # The slack left after the wires is shared along the path in proportion to
  # the delay before each boundary. Ports driven straight from a top-level
  # port take that port's budget. A port that no path crosses is read by no
  # other unit or reads nothing, and gets no delay on an output and its
  # minimum delay on an input. The times are those of the revision of the
  # whole-design run named in the synthesis document, and a path that fails
  # there fails in one of the units that it passes.
  set unit_budgets {
    {knp_align  i_blk                  260 {icache align ftq align, slack 846}}
    {knp_align  i_blk_valid            636 {icache align, slack 1914}}
    {knp_align  i_flush               1681 {port ftq align, slack 538}}
    {knp_align  i_grp_ready           2053 {port ftq uq dec align, slack 631}}
    {knp_align  i_pred_rd              958 {icache align ftq align, slack 829}}
    {knp_align  o_blk_ready            952 {align icache, slack 1492}}
    {knp_align  o_grp                  216 {align dec, slack 1325}}
    {knp_align  o_grp_valid            776 {align dec, slack 2149}}
    {knp_align  o_pd_redirect           86 {align ftq bpu uc icache, slack -300}}
    {knp_align  o_pd_redirect_valid    113 {align ftq bpu uc icache, slack -212}}
    {knp_align  o_pred_rd_ptr          308 {icache align ftq align, slack 846}}
    {knp_bpu    i_btb_ready            473 {btb bpu btb, slack 769}}
    {knp_bpu    i_ind_block           1221 {port ind bpu btb, slack 819}}
    {knp_bpu    i_ind_en               167 {regs bpu uc icache, slack 332}}
    {knp_bpu    i_ind_s2_hit           300 {ind bpu uc icache, slack 194}}
    {knp_bpu    i_ind_s2_meta          131 {no path}}
    {knp_bpu    i_ind_s2_target        176 {ind bpu ftq icache itlb, slack 660}}
    {knp_bpu    i_ind_s2_valid         131 {no path}}
    {knp_bpu    i_l0_hit               944 {bpu btb bpu btb, slack 283}}
    {knp_bpu    i_l0_pred              965 {bpu btb bpu btb, slack 347}}
    {knp_bpu    i_l1_hit               570 {btb bpu uc icache, slack -262}}
    {knp_bpu    i_l1_meta              544 {btb bpu uc icache, slack -217}}
    {knp_bpu    i_l1_pc                131 {no path}}
    {knp_bpu    i_l1_pred              131 {no path}}
    {knp_bpu    i_l1_target            758 {btb bpu ftq icache itlb, slack -20}}
    {knp_bpu    i_l1_valid             131 {no path}}
    {knp_bpu    i_pd_restart_ghist    1784 {uc ftq bpu perc, slack 1147}}
    {knp_bpu    i_pd_restart_phist    1797 {uc ftq bpu ind, slack 1160}}
    {knp_bpu    i_pd_restart_pred      728 {uc ftq bpu btb, slack 607}}
    {knp_bpu    i_pd_restart_ras      2437 {uc ftq bpu, slack 1538}}
    {knp_bpu    i_pd_restart_start    1096 {uc ftq bpu btb, slack 97}}
    {knp_bpu    i_perc_block          1226 {port perc bpu btb, slack 806}}
    {knp_bpu    i_perc_en              161 {regs bpu uc icache, slack 194}}
    {knp_bpu    i_perc_ready           429 {perc bpu perc, slack 1667}}
    {knp_bpu    i_perc_s1_idx         1261 {perc bpu ftq, slack 2295}}
    {knp_bpu    i_perc_s3_sum          710 {perc bpu uc icache, slack -567}}
    {knp_bpu    i_ras_ckpt             571 {ind bpu uc icache, slack -195}}
    {knp_bpu    i_ras_en               161 {regs bpu uc icache, slack 299}}
    {knp_bpu    i_restart_ghist       1952 {port ftq bpu perc, slack 700}}
    {knp_bpu    i_restart_phist       1974 {port ftq bpu ind, slack 719}}
    {knp_bpu    i_restart_pred        1741 {port ftq bpu perc, slack 719}}
    {knp_bpu    i_restart_ras_ckpt    2443 {port ftq bpu, slack 1067}}
    {knp_bpu    i_restart_redirect     965 {port ftq bpu btb, slack 402}}
    {knp_bpu    i_restart_start       1698 {port ftq bpu, slack 368}}
    {knp_bpu    i_restart_target      1091 {port ftq bpu btb, slack 661}}
    {knp_bpu    i_restart_valid        886 {port ftq bpu uc icache, slack -496}}
    {knp_bpu    i_room                1523 {port ftq bpu btb, slack 261}}
    {knp_bpu    i_s0_block            1253 {port btb bpu btb, slack 816}}
    {knp_bpu    i_wr_ptr              2166 {ftq bpu, slack 2472}}
    {knp_bpu    o_ind_s0_phist        2200 {perc bpu ind, slack 623}}
    {knp_bpu    o_ind_s0_valid        2139 {perc bpu ind, slack 572}}
    {knp_bpu    o_l0_wr_keep           521 {bpu btb, slack 2071}}
    {knp_bpu    o_l0_wr_pc             387 {bpu btb, slack 1737}}
    {knp_bpu    o_l0_wr_pred          2248 {perc bpu btb, slack 1195}}
    {knp_bpu    o_l0_wr_valid         2029 {port ftq bpu btb, slack 627}}
    {knp_bpu    o_pc_hi               1762 {bpu uq, slack 2456}}
    {knp_bpu    o_perc_s0_ghist       2188 {perc bpu perc, slack 632}}
    {knp_bpu    o_perc_s0_phist       2334 {perc bpu perc, slack 708}}
    {knp_bpu    o_perc_s0_valid       1793 {perc bpu perc, slack 140}}
    {knp_bpu    o_perc_s3_valid       2604 {no path}}
    {knp_bpu    o_ras_pop             2239 {perc bpu ind, slack 727}}
    {knp_bpu    o_ras_push            2025 {perc bpu ind, slack 508}}
    {knp_bpu    o_ras_push_addr       2347 {btb bpu ind, slack 875}}
    {knp_bpu    o_ras_restore          422 {bpu ind, slack 1995}}
    {knp_bpu    o_ras_restore_addr     954 {bpu ind, slack 2338}}
    {knp_bpu    o_ras_restore_ckpt     413 {bpu ind, slack 1989}}
    {knp_bpu    o_ras_restore_pop      715 {bpu ind, slack 2250}}
    {knp_bpu    o_ras_restore_push     520 {bpu ind, slack 2106}}
    {knp_bpu    o_ras_restore_undo     502 {bpu ind, slack 2100}}
    {knp_bpu    o_s0_pc               1854 {perc bpu perc, slack 185}}
    {knp_bpu    o_s0_valid            1741 {perc bpu btb, slack 77}}
    {knp_bpu    o_s1_pc                113 {bpu btb bpu btb, slack 283}}
    {knp_bpu    o_s2_ind_meta         1795 {bpu ftq, slack 2165}}
    {knp_bpu    o_s2_live             2158 {perc bpu ftq, slack 730}}
    {knp_bpu    o_s2_meta             2240 {btb bpu ftq, slack 1845}}
    {knp_bpu    o_s2_override         2604 {no path}}
    {knp_bpu    o_s2_pred             1112 {btb bpu uc icache, slack -242}}
    {knp_bpu    o_s2_ptr               157 {bpu uc icache, slack 856}}
    {knp_bpu    o_s2_ras_ckpt         2129 {ind bpu ftq, slack 1841}}
    {knp_bpu    o_s2_src              2292 {btb bpu ftq, slack 1329}}
    {knp_bpu    o_s2_valid            1287 {perc bpu uc icache, slack -585}}
    {knp_bpu    o_s3_override         1392 {perc bpu ftq icache itlb, slack -282}}
    {knp_bpu    o_s3_perc             1453 {bpu ftq, slack 1917}}
    {knp_bpu    o_s3_pred             2087 {perc bpu ftq, slack 1051}}
    {knp_bpu    o_s3_ptr               209 {bpu ftq uq, slack 1320}}
    {knp_bpu    o_s3_sum              2236 {perc bpu ftq, slack 1584}}
    {knp_bpu    o_s3_valid            1330 {port ftq bpu ftq icache itlb, slack -209}}
    {knp_bpu    o_wr_bad               245 {bpu ftq icache, slack 1522}}
    {knp_bpu    o_wr_ghist            1163 {bpu ftq, slack 2364}}
    {knp_bpu    o_wr_perc_idx         1507 {perc bpu ftq, slack 2295}}
    {knp_bpu    o_wr_perc_valid       1025 {bpu ftq, slack 2342}}
    {knp_bpu    o_wr_phist            1157 {bpu ftq, slack 2367}}
    {knp_bpu    o_wr_pred             2057 {bpu btb bpu ftq, slack 1135}}
    {knp_bpu    o_wr_start             244 {bpu ftq icache itlb, slack 1132}}
    {knp_bpu    o_wr_valid            1410 {perc bpu ftq icache itlb, slack -235}}
    {knp_btb    i_flush                941 {regs btb, slack 2306}}
    {knp_btb    i_l0_en                178 {regs btb bpu btb, slack 494}}
    {knp_btb    i_l0_wr_keep           572 {bpu btb, slack 2071}}
    {knp_btb    i_l0_wr_pc             438 {bpu btb, slack 1737}}
    {knp_btb    i_l0_wr_pred          2299 {perc bpu btb, slack 1195}}
    {knp_btb    i_l0_wr_valid         2080 {port ftq bpu btb, slack 627}}
    {knp_btb    i_l1_en                178 {regs btb bpu btb, slack 494}}
    {knp_btb    i_s0_pc               1905 {perc bpu btb, slack 200}}
    {knp_btb    i_s0_redirect          782 {from i_redirect_valid}}
    {knp_btb    i_s0_valid            1792 {perc bpu btb, slack 77}}
    {knp_btb    i_s1_pc                164 {bpu btb bpu btb, slack 283}}
    {knp_btb    i_train                801 {ftq btb ftq port, slack -1}}
    {knp_btb    i_train_valid         2117 {ftq perc ftq btb, slack 948}}
    {knp_btb    o_l0_hit               893 {bpu btb bpu btb, slack 283}}
    {knp_btb    o_l0_pred              914 {bpu btb bpu btb, slack 347}}
    {knp_btb    o_l1_hit               519 {btb bpu uc icache, slack -262}}
    {knp_btb    o_l1_meta              493 {btb bpu uc icache, slack -217}}
    {knp_btb    o_l1_pc               2604 {no path}}
    {knp_btb    o_l1_pred             2604 {no path}}
    {knp_btb    o_l1_target            707 {btb bpu ftq icache itlb, slack -20}}
    {knp_btb    o_l1_valid            2604 {no path}}
    {knp_btb    o_ready                422 {btb bpu btb, slack 769}}
    {knp_btb    o_s0_block            1202 {port btb bpu btb, slack 816}}
    {knp_btb    o_train_ready         1738 {ftq btb ftq port, slack 2}}
    {knp_dec    i_flush               1383 {port ftq dec uc, slack 127}}
    {knp_dec    i_grp                  267 {align dec, slack 1325}}
    {knp_dec    i_grp_valid            827 {align dec, slack 2149}}
    {knp_dec    i_ready               1826 {port ftq uq dec align, slack 636}}
    {knp_dec    o_grp_ready           2002 {port ftq uq dec align, slack 631}}
    {knp_dec    o_lane_valid          1754 {port ftq dec uc, slack 117}}
    {knp_dec    o_last                 297 {dec uq, slack 1711}}
    {knp_dec    o_unmasked_lane_valid  249 {dec uq, slack 1182}}
    {knp_dec    o_unmasked_valid       210 {dec uq, slack 1295}}
    {knp_dec    o_uop                  171 {dec uq, slack 940}}
    {knp_dec    o_valid               1913 {port ftq dec uc, slack 389}}
    {knp_ftq    i_btb_train_ready     1789 {ftq btb ftq port, slack 2}}
    {knp_ftq    i_fetch_ready         2243 {perc bpu uc ftq, slack 235}}
    {knp_ftq    i_ind_train_ready      546 {ind ftq port, slack 1536}}
    {knp_ftq    i_pd_redirect          524 {uc ftq bpu uc icache, slack -323}}
    {knp_ftq    i_pd_redirect_valid    235 {uc ftq bpu uc icache, slack 139}}
    {knp_ftq    i_perc_train_ready    1608 {ftq perc ftq port, slack 473}}
    {knp_ftq    i_pf_ready            2193 {port ftq icache ftq, slack 981}}
    {knp_ftq    i_pred_rd_ptr          359 {icache align ftq align, slack 846}}
    {knp_ftq    i_s2_ind_meta         1846 {bpu ftq, slack 2165}}
    {knp_ftq    i_s2_live             2209 {perc bpu ftq, slack 730}}
    {knp_ftq    i_s2_meta             2291 {btb bpu ftq, slack 1845}}
    {knp_ftq    i_s2_override          131 {no path}}
    {knp_ftq    i_s2_pred             2319 {btb bpu ftq, slack 1197}}
    {knp_ftq    i_s2_ptr               440 {bpu ftq, slack 1929}}
    {knp_ftq    i_s2_ras_ckpt         2180 {ind bpu ftq, slack 1841}}
    {knp_ftq    i_s2_src              2343 {btb bpu ftq, slack 1329}}
    {knp_ftq    i_s2_valid            2112 {perc bpu ftq, slack 602}}
    {knp_ftq    i_s3_override         1443 {perc bpu ftq icache itlb, slack -282}}
    {knp_ftq    i_s3_perc             1504 {bpu ftq, slack 1917}}
    {knp_ftq    i_s3_pred             2138 {perc bpu ftq, slack 1051}}
    {knp_ftq    i_s3_ptr               260 {bpu ftq uq, slack 1320}}
    {knp_ftq    i_s3_sum              2287 {perc bpu ftq, slack 1584}}
    {knp_ftq    i_s3_valid            1381 {port ftq bpu ftq icache itlb, slack -209}}
    {knp_ftq    i_uc_pred_rd_ptr       168 {uc ftq uc icache, slack 370}}
    {knp_ftq    i_wr_bad               296 {bpu ftq icache, slack 1522}}
    {knp_ftq    i_wr_ghist            1214 {bpu ftq, slack 2364}}
    {knp_ftq    i_wr_perc_idx         1558 {perc bpu ftq, slack 2295}}
    {knp_ftq    i_wr_perc_valid       1076 {bpu ftq, slack 2342}}
    {knp_ftq    i_wr_phist            1208 {bpu ftq, slack 2367}}
    {knp_ftq    i_wr_pred             2208 {bpu btb bpu ftq, slack 1135}}
    {knp_ftq    i_wr_start             295 {bpu ftq icache itlb, slack 1132}}
    {knp_ftq    i_wr_valid            1461 {perc bpu ftq icache itlb, slack -235}}
    {knp_ftq    o_btb_train            750 {ftq btb ftq port, slack -1}}
    {knp_ftq    o_btb_train_valid     1966 {ftq perc ftq btb, slack 948}}
    {knp_ftq    o_fetch                878 {ftq icache itlb, slack 768}}
    {knp_ftq    o_fetch_valid         1577 {perc bpu ftq icache itlb, slack -282}}
    {knp_ftq    o_final_ptr           2604 {no path}}
    {knp_ftq    o_final_ptr_nxt       1595 {port ftq bpu ftq uq, slack -57}}
    {knp_ftq    o_flush               1114 {port ftq uc icache, slack -359}}
    {knp_ftq    o_ind_train            939 {ftq ind, slack 2320}}
    {knp_ftq    o_ind_train_valid      904 {ftq ind, slack 2306}}
    {knp_ftq    o_pd_restart_ghist    1733 {uc ftq bpu perc, slack 1147}}
    {knp_ftq    o_pd_restart_phist    1746 {uc ftq bpu ind, slack 1160}}
    {knp_ftq    o_pd_restart_pred      677 {uc ftq bpu btb, slack 607}}
    {knp_ftq    o_pd_restart_ras      2386 {uc ftq bpu, slack 1538}}
    {knp_ftq    o_pd_restart_start    1045 {uc ftq bpu btb, slack 97}}
    {knp_ftq    o_perc_train          1020 {ftq perc ftq port, slack 448}}
    {knp_ftq    o_perc_train_valid    2124 {ftq btb ftq perc, slack 505}}
    {knp_ftq    o_pf                  1141 {ftq icache, slack 831}}
    {knp_ftq    o_pf_valid            1762 {perc bpu ftq icache, slack -33}}
    {knp_ftq    o_pred_rd              907 {icache align ftq align, slack 829}}
    {knp_ftq    o_redirect_src        2413 {port ftq regs, slack 1165}}
    {knp_ftq    o_restart_ghist       1901 {port ftq bpu perc, slack 700}}
    {knp_ftq    o_restart_phist       1923 {port ftq bpu ind, slack 719}}
    {knp_ftq    o_restart_pred        1690 {port ftq bpu perc, slack 719}}
    {knp_ftq    o_restart_ras_ckpt    2392 {port ftq bpu, slack 1067}}
    {knp_ftq    o_restart_redirect     914 {port ftq bpu btb, slack 402}}
    {knp_ftq    o_restart_start       1647 {port ftq bpu, slack 368}}
    {knp_ftq    o_restart_target      1040 {port ftq bpu btb, slack 661}}
    {knp_ftq    o_restart_valid        835 {port ftq bpu uc icache, slack -496}}
    {knp_ftq    o_room                1472 {port ftq bpu btb, slack 261}}
    {knp_ftq    o_squash               131 {ftq uq uc icache itlb, slack 690}}
    {knp_ftq    o_uc_pred_rd           659 {uc ftq uc icache, slack 370}}
    {knp_ftq    o_wr_ptr              2115 {ftq bpu, slack 2472}}
    {knp_icache i_blk_ready           1003 {align icache, slack 1492}}
    {knp_icache i_fence_i              921 {port icache uc, slack 112}}
    {knp_icache i_fetch                929 {ftq icache itlb, slack 768}}
    {knp_icache i_fetch_valid         1723 {perc bpu uc icache itlb, slack -501}}
    {knp_icache i_flush               1390 {port ftq icache, slack 90}}
    {knp_icache i_ftq_full            2522 {port ftq icache, slack 1166}}
    {knp_icache i_invalidate           198 {regs icache uc, slack 873}}
    {knp_icache i_pf                  1192 {ftq icache, slack 831}}
    {knp_icache i_pf_en                317 {regs icache, slack 1590}}
    {knp_icache i_pf_valid            1813 {perc bpu ftq icache, slack -33}}
    {knp_icache i_tlb_resp            1205 {itlb icache, slack 384}}
    {knp_icache i_uc_served           1681 {perc bpu uc icache, slack -587}}
    {knp_icache o_axi_arvalid          500 {icache port, slack 1923}}
    {knp_icache o_blk                  209 {icache align ftq align, slack 846}}
    {knp_icache o_blk_valid            585 {icache align, slack 1914}}
    {knp_icache o_evict_set            322 {icache uc, slack 1461}}
    {knp_icache o_evict_valid         1311 {port icache uc, slack 85}}
    {knp_icache o_evict_way           1207 {icache uc, slack 877}}
    {knp_icache o_fetch_ready          710 {icache uc, slack 1412}}
    {knp_icache o_miss                1872 {icache regs, slack 2431}}
    {knp_icache o_pf_issued           2373 {port icache regs, slack 1961}}
    {knp_icache o_pf_ready            2142 {port ftq icache ftq, slack 981}}
    {knp_icache o_pf_used             1736 {icache regs, slack 2458}}
    {knp_icache o_tlb_req             1997 {perc bpu uc icache itlb, slack -501}}
    {knp_icache o_tlb_req_valid       2259 {perc bpu uc icache itlb, slack -244}}
    {knp_icache o_tlb_walk_ok         2308 {perc bpu uc icache itlb, slack 11}}
    {knp_ind    i_clear                950 {regs ind, slack 2309}}
    {knp_ind    i_en                   732 {regs ind, slack 2199}}
    {knp_ind    i_ras_pop             2290 {perc bpu ind, slack 727}}
    {knp_ind    i_ras_push            2076 {perc bpu ind, slack 508}}
    {knp_ind    i_ras_push_addr       2398 {btb bpu ind, slack 875}}
    {knp_ind    i_ras_restore          473 {bpu ind, slack 1995}}
    {knp_ind    i_ras_restore_addr    1005 {bpu ind, slack 2338}}
    {knp_ind    i_ras_restore_ckpt     464 {bpu ind, slack 1989}}
    {knp_ind    i_ras_restore_pop      766 {bpu ind, slack 2250}}
    {knp_ind    i_ras_restore_push     571 {bpu ind, slack 2106}}
    {knp_ind    i_ras_restore_undo     553 {bpu ind, slack 2100}}
    {knp_ind    i_s0_pc               2254 {perc bpu ind, slack 600}}
    {knp_ind    i_s0_phist            2251 {perc bpu ind, slack 623}}
    {knp_ind    i_s0_redirect          782 {from i_redirect_valid}}
    {knp_ind    i_s0_valid            2190 {perc bpu ind, slack 572}}
    {knp_ind    i_train                990 {ftq ind, slack 2320}}
    {knp_ind    i_train_valid          955 {ftq ind, slack 2306}}
    {knp_ind    o_ras_ckpt             520 {ind bpu uc icache, slack -195}}
    {knp_ind    o_ready                684 {ind regs port, slack 1672}}
    {knp_ind    o_s0_block            1170 {port ind bpu btb, slack 819}}
    {knp_ind    o_s2_hit               249 {ind bpu uc icache, slack 194}}
    {knp_ind    o_s2_meta             2604 {no path}}
    {knp_ind    o_s2_target            125 {ind bpu ftq icache itlb, slack 660}}
    {knp_ind    o_s2_valid            2604 {no path}}
    {knp_ind    o_train_ready          495 {ind ftq port, slack 1536}}
    {knp_itlb   i_req                 2048 {perc bpu uc icache itlb, slack -501}}
    {knp_itlb   i_req_valid           2310 {perc bpu uc icache itlb, slack -244}}
    {knp_itlb   i_sfence_addr          782 {from i_redirect}}
    {knp_itlb   i_sfence_addr_valid    782 {from i_redirect}}
    {knp_itlb   i_sfence_asid          782 {from i_redirect}}
    {knp_itlb   i_sfence_asid_valid    782 {from i_redirect}}
    {knp_itlb   i_sfence_valid        1561 {port itlb, slack 1173}}
    {knp_itlb   i_walk_ok             2359 {perc bpu uc icache itlb, slack 11}}
    {knp_itlb   o_miss                2500 {perc bpu uc icache itlb regs, slack 57}}
    {knp_itlb   o_ptw_req_valid        396 {itlb port, slack 1956}}
    {knp_itlb   o_resp                1154 {itlb icache, slack 384}}
    {knp_perc   i_flush                970 {regs perc, slack 2315}}
    {knp_perc   i_s0_ghist            2239 {perc bpu perc, slack 632}}
    {knp_perc   i_s0_pc               1908 {perc bpu perc, slack 185}}
    {knp_perc   i_s0_phist            2385 {perc bpu perc, slack 708}}
    {knp_perc   i_s0_redirect          782 {from i_redirect_valid}}
    {knp_perc   i_s0_valid            1844 {perc bpu perc, slack 140}}
    {knp_perc   i_s2_ofs              1680 {btb perc, slack 1766}}
    {knp_perc   i_s3_ptr               131 {no path}}
    {knp_perc   i_s3_valid             131 {no path}}
    {knp_perc   i_theta                242 {regs perc ftq port, slack 1181}}
    {knp_perc   i_train               1071 {ftq perc ftq port, slack 448}}
    {knp_perc   i_train_valid         2275 {ftq btb ftq perc, slack 505}}
    {knp_perc   o_mon_pred            2604 {no path}}
    {knp_perc   o_mon_pred_valid      2604 {no path}}
    {knp_perc   o_mon_read_idx        2604 {no path}}
    {knp_perc   o_mon_read_valid      2604 {no path}}
    {knp_perc   o_mon_sweep           2604 {no path}}
    {knp_perc   o_mon_train           2604 {no path}}
    {knp_perc   o_mon_train_valid     2604 {no path}}
    {knp_perc   o_mon_write           2604 {no path}}
    {knp_perc   o_mon_write_valid     2604 {no path}}
    {knp_perc   o_ready                378 {perc bpu perc, slack 1667}}
    {knp_perc   o_s0_block            1175 {port perc bpu btb, slack 806}}
    {knp_perc   o_s1_idx              1210 {perc bpu ftq, slack 2295}}
    {knp_perc   o_s3_sum               659 {perc bpu uc icache, slack -567}}
    {knp_perc   o_train_ready         1557 {ftq perc ftq port, slack 473}}
    {knp_regs   i_flush_pred_busy      995 {btb regs port, slack 1604}}
    {knp_regs   i_ic_miss             1923 {icache regs, slack 2431}}
    {knp_regs   i_itlb_miss           2551 {perc bpu uc icache itlb regs, slack 57}}
    {knp_regs   i_pf_issued           2424 {port icache regs, slack 1961}}
    {knp_regs   i_pf_used             1787 {icache regs, slack 2458}}
    {knp_regs   i_redirect_src        2464 {port ftq regs, slack 1165}}
    {knp_regs   i_uc_miss             2544 {perc bpu uc regs, slack 649}}
    {knp_regs   i_uop_fire            2342 {port ftq uq regs, slack 1468}}
    {knp_regs   i_uop_lane_valid      1948 {port ftq uq regs, slack 1186}}
    {knp_regs   i_uop_src_uc           701 {uq regs, slack 2102}}
    {knp_regs   o_ctrl                 110 {regs bpu uc icache, slack 194}}
    {knp_regs   o_flush_ic             147 {regs icache uc, slack 873}}
    {knp_regs   o_flush_pred           890 {regs btb, slack 2306}}
    {knp_regs   o_flush_uc             146 {regs uc icache, slack 914}}
    {knp_regs   o_theta                191 {regs perc ftq port, slack 1181}}
    {knp_uc     i_blk                 1049 {icache uc, slack 2210}}
    {knp_uc     i_blk_ready           1632 {align uc, slack 1934}}
    {knp_uc     i_blk_valid           1014 {icache uc, slack 2185}}
    {knp_uc     i_dec_lane_valid      1805 {port ftq dec uc, slack 117}}
    {knp_uc     i_dec_last             481 {dec uc, slack 1987}}
    {knp_uc     i_dec_ready           1883 {port ftq uq uc, slack 660}}
    {knp_uc     i_dec_uop              290 {dec uc, slack 1433}}
    {knp_uc     i_dec_valid           1964 {port ftq dec uc, slack 389}}
    {knp_uc     i_enable               243 {regs uc, slack 1202}}
    {knp_uc     i_evict_set            373 {icache uc, slack 1461}}
    {knp_uc     i_evict_valid         1362 {port icache uc, slack 85}}
    {knp_uc     i_evict_way           1258 {icache uc, slack 877}}
    {knp_uc     i_fence_i              952 {port uc icache, slack 198}}
    {knp_uc     i_fetch               1228 {ftq uc, slack 1171}}
    {knp_uc     i_fetch_valid         1840 {perc bpu ftq uc, slack -18}}
    {knp_uc     i_flush               1165 {port ftq uc icache, slack -359}}
    {knp_uc     i_flush_all            247 {regs uc icache, slack 918}}
    {knp_uc     i_pred_rd              710 {uc ftq uc icache, slack 370}}
    {knp_uc     i_ready               1322 {port ftq uq uc icache itlb, slack -270}}
    {knp_uc     i_s2_pred             1163 {btb bpu uc icache, slack -242}}
    {knp_uc     i_s2_ptr               208 {bpu uc icache, slack 856}}
    {knp_uc     i_s2_valid            1338 {perc bpu uc icache, slack -585}}
    {knp_uc     i_sfence_asid          782 {from i_redirect}}
    {knp_uc     i_sfence_asid_valid    782 {from i_redirect}}
    {knp_uc     i_sfence_valid         951 {port uc icache, slack 203}}
    {knp_uc     o_fetch_ready         1642 {perc bpu uc icache itlb, slack -501}}
    {knp_uc     o_lane_valid           560 {uc uq uc icache itlb, slack 271}}
    {knp_uc     o_last                2604 {no path}}
    {knp_uc     o_line_wr             2604 {no path}}
    {knp_uc     o_line_wr_valid       2604 {no path}}
    {knp_uc     o_miss                2493 {perc bpu uc regs, slack 649}}
    {knp_uc     o_pred_rd_ptr          117 {uc ftq uc icache, slack 370}}
    {knp_uc     o_redirect             100 {uc ftq bpu uc icache, slack -323}}
    {knp_uc     o_redirect_valid       126 {uc ftq bpu uc icache, slack -256}}
    {knp_uc     o_served              1630 {perc bpu uc icache, slack -587}}
    {knp_uc     o_uop                  693 {uc uq, slack 448}}
    {knp_uc     o_valid                235 {uc uq, slack 1026}}
    {knp_uq     i_dec_lane_valid       300 {dec uq, slack 1182}}
    {knp_uq     i_dec_last             348 {dec uq, slack 1711}}
    {knp_uq     i_dec_uop              222 {dec uq, slack 940}}
    {knp_uq     i_dec_valid            261 {dec uq, slack 1295}}
    {knp_uq     i_final_ptr           1746 {port ftq bpu ftq uq, slack -57}}
    {knp_uq     i_flush               1165 {port ftq uq uc icache itlb, slack -281}}
    {knp_uq     i_pc_hi               1813 {bpu uq, slack 2456}}
    {knp_uq     i_ready                782 {from i_uop_ready}}
    {knp_uq     i_squash               182 {ftq uq uc icache itlb, slack 690}}
    {knp_uq     i_uc_lane_valid        611 {uc uq uc icache itlb, slack 271}}
    {knp_uq     i_uc_last              131 {no path}}
    {knp_uq     i_uc_uop               744 {uc uq, slack 448}}
    {knp_uq     i_uc_valid             286 {uc uq, slack 1026}}
    {knp_uq     o_count               2604 {no path}}
    {knp_uq     o_dec_ready           1775 {port ftq uq dec align, slack 636}}
    {knp_uq     o_lane_valid          1421 {port ftq uq port, slack 776}}
    {knp_uq     o_uc_ready            1271 {port ftq uq uc icache itlb, slack -270}}
    {knp_uq     o_uop                  650 {uq regs, slack 2102}}
    {knp_uq     o_valid               1395 {port ftq uq port, slack 818}}
  }

  set taken {}
  foreach row $unit_budgets {
    lassign $row unit patterns time
    if {$unit != $::env(DESIGN_NAME)} {
      continue
    }
    if {[llength [matching_ports $patterns]] == 0} {
      error "unit budget of $unit names no port: $patterns"
    }
    set ports [other_ports [matching_ports $patterns] $taken]
    lassign [split_ports $ports] inputs outputs
    if {[llength $inputs] > 0} {
      set_input_delay -max $time -clock io_clock $inputs
      set_input_delay -min [expr {$clock_period * $hold_fraction}] -clock io_clock $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -max [expr {$clock_period - $time}] -clock io_clock $outputs
      set_output_delay -min [expr {$clock_period * $hold_fraction}] -clock io_clock $outputs
    }
    set taken [concat $taken $ports]
  }

  set backend_ports [other_ports $backend_ports $taken]
  set link_ports [other_ports $link_ports $taken]
  set_port_budget $backend_ports $backend_fraction io_clock
  set_port_budget $link_ports $link_fraction io_clock

  set unbudgeted [other_ports [concat [all_inputs] [all_outputs]] \
    [concat $taken $backend_ports $link_ports]]
  if {[llength $unbudgeted] > 0} {
    set names {}
    foreach port $unbudgeted {
      lappend names [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    }
    error "no budget for ports of $::env(DESIGN_NAME): [lsort -unique $names]"
  }
}
