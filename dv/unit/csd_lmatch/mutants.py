#!/usr/bin/env python3
"""Deliberate test bugs for the csd_lmatch testbench.

Each bug below is applied to a copy of rtl/ under build/lmatch/mut/<name>/, never to the
product. The copy is built and run with the unit testbench at the test size, and the bug
counts as caught when the run fails (a mismatch, a coverage error or a checker assertion).

| name                 | deliberate test bug                                      |
|----------------------|----------------------------------------------------------|
| tie_to_higher        | equal costs go to the higher disparity                   |
| no_move_up           | a range below zero is clamped instead of moved           |
| rl_keep_smaller      | two right-to-left samples meeting keep the smaller one   |
| no_edge_replication  | words left of the image keep their own pixels            |
| no_row_replacement   | rows below the last line are not replaced                |
| three_legal_enough   | three legal positions are enough for a search            |
| no_prior_penalty     | the prior penalty is never added                         |
| free_mark_ignored    | a row starts whatever the free mark says                 |
| margin_inclusive     | a runner-up at exactly s1 + MARGIN_L counts as unique    |
| margin_dropped       | the uniqueness threshold is s1, whatever MARGIN_L says   |
| prior_in_uniqueness  | the uniqueness test sees the cost, prior term included   |
| threshold_lower_half | the threshold comes from the lower half of the tree      |
| window_gap_adjacent  | cell 16 counts as a neighbour of cell 15 in two windows  |
| window_gap_back      | cell 15 counts as a neighbour of cell 16 in two windows  |
| lr_unique_ignored    | the left-to-right uniqueness flag is not used            |
| rl_unique_ignored    | the right-to-left uniqueness flag is not used            |
| veto_ignored         | an ambiguous global block does not veto its blocks       |
| veto_neighbour       | the veto is taken from the global block to the right     |
| reject_if_ambiguous  | a far-apart pair counts l_reject even when ambiguous     |
| reject_every_loss    | every searched block that is not kept counts l_reject    |
| no_sweep_wait        | a row starts while the row two back is still swept       |
| no_prior_wait        | a row starts before its prior row is complete            |
| refill_next_word     | a left-to-right refill loads the word just entered       |
| heads_b_one_window   | stream b's first words go to registers in one window too |
| refill_after_fill    | a refill waits while the lane fetches or takes a word    |
| guard_can_win        | a guard cell enters the minimum tree                     |
| guard_not_rival      | a guard cell is left out of the uniqueness test          |
| guard_not_cut        | the guard below the range is not cut at d = 0            |
| guard_on_split       | a split range gets guard cells too                       |
"""

import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..', '..'))
OUT = os.path.join(ROOT, 'build', 'lmatch', 'mut')
TB = os.path.join(ROOT, 'dv', 'unit', 'csd_lmatch')

BUGS = {
    'tie_to_higher': ('csd_lmatch_half.sv', '(upper_cost < lower_cost)', '(upper_cost <= lower_cost)'),
    'no_move_up': ('csd_lmatch_disp.sv', 'flow_next[3].hi = flow_q[2].hi - flow_q[2].lo;',
                   'flow_next[3].hi = flow_q[2].hi;'),
    'rl_keep_smaller': ('csd_lmatch_rowbuf.sv', '(rl_old.d >= w1_d_q)', '(rl_old.d <= w1_d_q)'),
    'no_edge_replication': ('csd_lmatch_tile.sv', 'word[r][e] = row[0];', 'word[r][e] = row[e];'),
    'no_row_replacement': ('csd_lmatch_tile.sv', "if (row_map[r] == RROW_W'(t)) begin", 'if (r == t) begin'),
    'three_legal_enough': ('csd_lmatch_disp.sv', ">= col_t'(4)", ">= col_t'(3)"),
    'no_prior_penalty': ('csd_lmatch_cells.sv', "pen_q[k] <= cfg_q.prior.valid ? ramp_a_pen_q : '0;",
                         "pen_q[k] <= '0;"),
    'free_mark_ignored': ('csd_lmatch.sv', '(next_row_q < dense_lmatch_free.row);', "1'b1;"),
    'margin_inclusive': ('csd_lmatch_half.sv', "(THR_W'(sad_s6[k]) <= cells_half_thr_s9)",
                         "(THR_W'(sad_s6[k]) < cells_half_thr_s9)"),
    'margin_dropped': ('csd_lmatch_cells.sv', 'root_upper_s8 ? thr_upper_s8 : thr_lower_s8;',
                       "THR_W'(root_upper_s8 ? half_sad_s8[1] : half_sad_s8[0]);"),
    'prior_in_uniqueness': ('csd_lmatch_half.sv', "(first_s5 ? '0 : sad_s6[k])",
                            "(first_s5 ? SAD_W'(cells_half_pen[k]) : sad_s6[k])"),
    'threshold_lower_half': ('csd_lmatch_cells.sv', 'root_upper_s8 ? thr_upper_s8 : thr_lower_s8;',
                             'thr_lower_s8;'),
    'window_gap_adjacent': ('csd_lmatch_half.sv', "!(split && (w == CELL_W'(HALF_CELLS - 1)))",
                            "1'b1"),
    'window_gap_back': ('csd_lmatch_half.sv', "!(split && (w == CELL_W'(HALF_CELLS)))", "1'b1"),
    'lr_unique_ignored': ('csd_lmatch_lane.sv', 'rl_lr_unique_q <= lr_unique_q;',
                          "rl_lr_unique_q <= 1'b1;"),
    'rl_unique_ignored': ('csd_lmatch_lane.sv', '&& rl_lr_unique_q && cells_res_unique;',
                          '&& rl_lr_unique_q;'),
    'veto_ignored': ('csd_lmatch_disp.sv', 'last_flow.any && !last_flow.veto', 'last_flow.any'),
    'veto_neighbour': ('csd_lmatch_disp.sv', 'gres_amb_q[gres_bank_q][gb[GIDX_W-1:0]];',
                       "gres_amb_q[gres_bank_q][gb[GIDX_W-1:0] + 1'b1];"),
    'reject_if_ambiguous': ('csd_lmatch_lane.sv', 'rl_res_q.reject <= both_unique && !close_enough;',
                            'rl_res_q.reject <= cells_res_found && !close_enough;'),
    'reject_every_loss': ('csd_lmatch_rowbuf.sv', 'lmatch_csr_evt.l_reject <= w0_res_q.reject;',
                          'lmatch_csr_evt.l_reject <= !w0_res_q.lr.kept;'),
    'no_sweep_wait': ('csd_lmatch.sv', "(FROW_W'(next_row_q - sent_row_q) <= FROW_W'(1)) && !disp_busy",
                      '!disp_busy'),
    'no_prior_wait': ('csd_lmatch.sv', '&& row_gres_ok && row_prior_ok;', '&& row_gres_ok;'),
    'refill_next_word': ('csd_lmatch_lane.sv', "{1'b0, word} + (SLOT_W + 1)'(2);",
                         "{1'b0, word} + (SLOT_W + 1)'(1);"),
    'heads_b_one_window': ('csd_lmatch_lane.sv', 'assign fill_to_b = fill_split', 'assign fill_to_b = 1'),
    'refill_after_fill': ('csd_lmatch_lane.sv', 'assign serve_a = refill_a_q && !fill_write;',
                          'assign serve_a = refill_a_q && !tile_lane_fill_valid && !lane_tile_req;'),
    'guard_can_win': ('csd_lmatch_half.sv', 'ok: pick_s6[k]', 'ok: ok_s6[k]'),
    'guard_not_rival': ('csd_lmatch_half.sv', 'rival[k] = ok_s6[k]', 'rival[k] = pick_s6[k]'),
    'guard_not_cut': ('csd_lmatch_disp.sv', "flow_next[7].guard_lo = vmin(val_t'(guard), flow_q[6].lo);",
                      "flow_next[7].guard_lo = val_t'(guard);"),
    'guard_on_split': ('csd_lmatch_disp.sv', 'if (flow_q[6].split) begin', "if (1'b0) begin"),
}

RTL = ['csd_pkg.sv', 'csd_lmatch_pkg.sv', 'csd_ram_sp.sv', 'csd_lmatch_half.sv', 'csd_lmatch_cells.sv',
       'csd_fifo.sv', 'csd_lmatch_lane.sv',
       'csd_lmatch_tile.sv', 'csd_lmatch_prior.sv', 'csd_lmatch_disp.sv', 'csd_lmatch_rowbuf.sv',
       'csd_lmatch.sv', 'csd_lmatch_chk.sv', 'csd_lmatch_half_chk.sv', 'csd_lmatch_cells_chk.sv',
       'csd_lmatch_lane_chk.sv', 'csd_lmatch_prior_chk.sv', 'csd_lmatch_rowbuf_chk.sv',
       'csd_fifo_chk.sv']


def run(name):
    path, old, new = BUGS[name]
    work = os.path.join(OUT, name)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, 'rtl'), os.path.join(work, 'rtl'))
    target = os.path.join(work, 'rtl', path)
    with open(target) as f:
        text = f.read()
    if old not in text:
        return name, 'not applied: pattern missing'
    with open(target, 'w') as f:
        f.write(text.replace(old, new, 1))
    cmd = ['verilator', '--cc', '--exe', '--build', '-j', '2', '--assert', '--top-module', 'tb_lmatch',
           '-Wno-fatal', '-CFLAGS', '-O1', '--x-assign', 'unique', '--x-initial', 'unique',
           '+define+CSD_CFG_TEST', '-CFLAGS', '-DCSD_CFG_TEST', '--Mdir', os.path.join(work, 'obj'),
           '-o', 'Vtb_lmatch'] + [os.path.join(work, 'rtl', f) for f in RTL] + \
          [os.path.join(TB, 'tb_lmatch.sv'), os.path.join(TB, 'tb_lmatch.cpp')]
    with open(os.path.join(work, 'build.log'), 'w') as log:
        if subprocess.call(cmd, stdout=log, stderr=subprocess.STDOUT) != 0:
            return name, 'not applied: build failed'
    with open(os.path.join(work, 'sim.log'), 'w') as log:
        try:
            rc = subprocess.call([os.path.join(work, 'obj', 'Vtb_lmatch')], stdout=log,
                                 stderr=subprocess.STDOUT, timeout=600)
        except subprocess.TimeoutExpired:
            return name, 'not decided: wall-clock time-out'
    return name, 'caught' if rc != 0 else 'MISSED'


def main():
    os.makedirs(OUT, exist_ok=True)
    names = sys.argv[1:] or list(BUGS)
    with ThreadPoolExecutor(max_workers=2) as pool:
        results = list(pool.map(run, names))
    for name, verdict in results:
        print(f'{name:20s} {verdict}')
    ok = all(v == 'caught' for _, v in results)
    print('PASS mutants-lmatch' if ok else 'FAIL mutants-lmatch')
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
