#!/usr/bin/env python3
# =============================================================================
# unit_cells.py : cells of each unit by function
# =============================================================================
"""Reads the hierarchy-kept netlist that make synth writes (units.json) and
prints, for each unit, its flops by bank and its other cells by the group of
registers and outputs that they drive."""

import collections
import json
import re
import sys

# -----------------------------------------------------------------------------
# Groups of combinational cells, by the names of the flops and outputs driven
# -----------------------------------------------------------------------------
# A cell belongs to the first group whose pattern matches any register or
# output in its fan-out cone, and an empty pattern takes every cell. Cells
# that match no group fall in control.
GROUPS = {
    'ksl_io_log': [
        ('replay read multiplexer and field compare',
         r'rq_match|rq_rdata|rq_hit|replay_seq_o|departure|rq_done|rq_rresp'),
        ('pointers, count and commit compare',
         r'head_reg|occupancy|replay_|push_idx|arrived'),
        ('entry load enables', r'u_data_gate|u_request_gate|entry_data'),
    ],
    'ksl_config': [
        ('integrity compare and encoder', r'differ_reg|src_cfg_integ'),
        ('read multiplexer', r's_apb_prdata'),
        ('bank write data and enables', r'u_regs'),
        ('command decode and outputs',
         r'w1c|inj_ecc_flip|command_data|_clear_o|inj_|wdg_|sw_|mm_clear|key_|'
         r'unlocked'),
    ],
    'ksl_config_regs': [
        ('reset values on the bank inputs', r''),
    ],
    'ksl_fault_collector': [
        ('reaction decode and outputs',
         r'irq_fault|nmi_req|rollback_req|reset_req|fail_safe|multi_o|ff_valid'),
        ('first-fault capture multiplexer', r'ff_info|ff_src|capture'),
        ('watchdog counter and comparator', r'wdg_'),
        ('sticky bits and W1C', r'sticky'),
    ],
    'ksl_compare': [
        ('stage inverters', r'^align2_reg$'),
        ('field comparators and reductions',
         r'real_diff|diff_any|eq_|rec_checked|rec_pc_eq|st_hit'),
        ('event encoder and counters', r'mm_|event_count|first_'),
    ],
    'ksl_fanout': [
        ('stage inverters, masks and idle values', r'line_reg|copy_o'),
    ],
    'ksl_rollback': [
        ('window and escalation', r'window_|escalate'),
        ('timers and counters', r'timer_reg|duration|rb_count|rb_last|drain_expired'),
    ],
    'ksl_selftest': [
        ('ECC flip decoder', r'st_ecc_flip'),
        ('timers', r'elapsed|timer_reg'),
    ],
    'ksl_alarm_router': [
        ('router arbiters and links', r''),
    ],
    'ksl_alarm_leaf': [
        ('leaf edge and pending logic', r''),
    ],
    'ksl_alarm_tree': [
        ('leaf and router inputs', r'u_leaf|u_router'),
        ('heartbeat, level reports and dead links',
         r'hb_|src_dead|pointer_reg|report'),
    ],
}

FLOP = re.compile(r'sg13g2_(dfrbp|sdf|dl)')
BUFFER = re.compile(r'sg13g2_buf_')


def bank_of(name):
    name = re.sub(r'^\\', '', name)
    return re.sub(r'\[\d+\]$', '', name)


# -----------------------------------------------------------------------------
# One module of the netlist
# -----------------------------------------------------------------------------
def module_cells(module, rules):
    cells = module['cells']
    names = {}
    for name, info in module['netnames'].items():
        for bit in info['bits']:
            if bit not in names or (names[bit].startswith('$') and not name.startswith('$')):
                names[bit] = name
    loads = collections.defaultdict(list)
    for cell_name, cell in cells.items():
        for port, bits in cell['connections'].items():
            if cell.get('port_directions', {}).get(port) == 'input':
                for bit in bits:
                    loads[bit].append(cell_name)
    outputs = {}
    for port_name, port in module['ports'].items():
        if port['direction'] == 'output':
            for bit in port['bits']:
                outputs.setdefault(bit, port_name)

    cones = {}

    def cone(cell_name):
        if cell_name in cones:
            return cones[cell_name]
        cones[cell_name] = frozenset()
        cell = cells[cell_name]
        found = set()
        for port, bits in cell['connections'].items():
            if cell.get('port_directions', {}).get(port) != 'output':
                continue
            for bit in bits:
                if bit in outputs:
                    found.add(outputs[bit])
                for load_name in loads[bit]:
                    load = cells[load_name]
                    if FLOP.match(load['type']):
                        found.add(bank_of(names.get(load['connections']['Q'][0], load_name)))
                    elif load['type'].startswith('sg13g2_'):
                        found |= cone(load_name)
                    else:
                        found.add(load_name.split('.')[-1])
        cones[cell_name] = frozenset(found)
        return cones[cell_name]

    banks = collections.Counter()
    groups = collections.Counter()
    for cell_name, cell in cells.items():
        kind = cell['type']
        if not kind.startswith('sg13g2_') and not kind.startswith('RM_'):
            continue
        if FLOP.match(kind):
            banks[bank_of(names.get(cell['connections']['Q'][0], cell_name))] += 1
        elif 'lgcp' in kind:
            groups['clock gates'] += 1
        elif BUFFER.match(kind):
            groups['buffers'] += 1
        else:
            sinks = cone(cell_name)
            for group, pattern in rules:
                if not pattern or any(re.search(pattern, sink) for sink in sinks):
                    groups[group] += 1
                    break
            else:
                groups['control'] += 1
    return banks, groups


# -----------------------------------------------------------------------------
# Units of the top module
# -----------------------------------------------------------------------------
def main():
    netlist = json.load(open(sys.argv[1]))['modules']
    top = sys.argv[2] if len(sys.argv) > 2 else 'ksl_dual_top'
    sys.setrecursionlimit(100000)

    children = collections.defaultdict(list)
    for name, module in netlist.items():
        for cell in module['cells'].values():
            if cell['type'] in netlist and cell['type'].startswith('ksl_'):
                children[name].append(cell['type'])

    for instance in sorted(children[top]):
        banks = collections.Counter()
        groups = collections.Counter()
        pending = [instance]
        while pending:
            name = pending.pop()
            base = name.split('$')[0]
            module_banks, module_groups = module_cells(netlist[name], GROUPS.get(base, []))
            banks += module_banks
            groups += module_groups
            pending += children[name]
        flops = sum(banks.values())
        print('%s  %d cells' % (instance.split('.')[-1], flops + sum(groups.values())))
        print('  %6d  flops' % flops)
        for bank, count in banks.most_common(6):
            print('  %6d    %s' % (count, bank))
        for group, count in groups.most_common():
            print('  %6d  %s' % (count, group))


if __name__ == '__main__':
    main()
