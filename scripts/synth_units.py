#!/usr/bin/env python3
# ============================================================================
# synth_units.py : cells and flops of each unit in the netlist
# ============================================================================

import collections
import re
import sys

path = sys.argv[1] if len(sys.argv) > 1 else 'build/synth/netlist.v'
text = open(path).read()
start = text.index('module cghn_top')
end = text.index('endmodule', start)
body = text[text.index(');', start)+2:end]
text = text[start:end]
inst_re = re.compile(r'^\s+(\S+)\s+(\\\S+|\S+)\s+\((.*?)\n\s+\);', re.S | re.M)
pin_re = re.compile(r'\.(\w+)\((.*?)\)(?:,|\s*$)', re.S)
OUT_PINS = {'Y', 'QN', 'Q', 'CON', 'SN', 'rd_out', 'H', 'L'}
UNITS = ['u_ingress', 'u_tracker', 'u_sf', 'u_snoop', 'u_scrub', 'u_mem', 'u_dbuf', 'u_rsp',
         'u_fence', 'u_regs', 'u_rst_sync']
def port_unit(name):
    n = name
    if n.startswith(('cl_hn_req', 'hn_cl_req', 'cl_hn_srsp', 'hn_cl_srsp', 'cl_hn_wdat', 'hn_cl_wdat')): return 'u_ingress'
    if n.startswith(('hn_cl_snp', 'cl_hn_snp')): return 'u_snoop'
    if n.startswith(('hn_cl_rsp', 'cl_hn_rsp', 'hn_cl_dat', 'cl_hn_dat')): return 'u_rsp'
    if 'axi' in n: return 'u_mem'
    if 'apb' in n or n == 'hn_soc_irq': return 'u_regs'
    if 'coh' in n: return 'u_fence'
    return None
def split_nets(s):
    s = s.strip()
    if s.startswith('{'): s = s[1:-1]
    return [x.strip() for x in s.split(',') if x.strip()]
cells = []
driver = {}
sinks = collections.defaultdict(list)
for m in inst_re.finditer(body):
    ctype, name, pins = m.group(1), m.group(2), m.group(3)
    if ctype in ('input', 'output', 'wire', 'assign'): continue
    idx = len(cells)
    unit = None
    for u in UNITS:
        if name.startswith('\\' + u + '.') or name.startswith(u + '.'):
            unit = u
    seq = ctype.startswith('DFF') or not ctype.endswith('_R')
    outs, ins = [], []
    for pm in pin_re.finditer(pins):
        pin, nets = pm.group(1), split_nets(pm.group(2))
        (outs if pin in OUT_PINS else ins).extend(nets)
    cells.append([ctype, name, unit, seq, outs, ins])
    for n in outs: driver[n] = idx
    for n in ins: sinks[n].append(idx)
# output ports
outport_unit = {}
for m in re.finditer(r'^\s+output\s+(?:\[[^\]]+\]\s+)?(\w+);', text, re.M):
    outport_unit[m.group(1)] = port_unit(m.group(1))
inport_unit = {}
for m in re.finditer(r'^\s+input\s+(?:\[[^\]]+\]\s+)?(\w+);', text, re.M):
    inport_unit[m.group(1)] = port_unit(m.group(1))
bit = {u: 1 << i for i, u in enumerate(UNITS)}
def net_base(n):
    return re.sub(r'\[\d+\]$', '', n)
# fanout masks by iterative DFS
sys.setrecursionlimit(10000)
fo = [None] * len(cells)
def fanout_mask(i):
    stack = [i]
    while stack:
        c = stack[-1]
        if fo[c] is not None:
            stack.pop(); continue
        pending = False
        mask = 0
        for n in cells[c][4]:
            pb = net_base(n)
            if pb in outport_unit and outport_unit[pb]: mask |= bit[outport_unit[pb]]
            for s in sinks.get(n, []):
                if cells[s][3]:
                    if cells[s][2]: mask |= bit[cells[s][2]]
                else:
                    if fo[s] is None:
                        stack.append(s); pending = True
                    else:
                        mask |= fo[s]
        if not pending:
            fo[c] = mask; stack.pop()
    return fo[i]
fi = [None] * len(cells)
def fanin_mask(i):
    stack = [i]
    while stack:
        c = stack[-1]
        if fi[c] is not None:
            stack.pop(); continue
        pending = False
        mask = 0
        for n in cells[c][5]:
            pb = net_base(n)
            if pb in inport_unit and inport_unit[pb]: mask |= bit[inport_unit[pb]]
            d = driver.get(n)
            if d is None: continue
            if cells[d][3]:
                if cells[d][2]: mask |= bit[cells[d][2]]
            else:
                if fi[d] is None:
                    stack.append(d); pending = True
                else:
                    mask |= fi[d]
        if not pending:
            fi[c] = mask; stack.pop()
    return fi[i]
count = collections.Counter(); flops = collections.Counter(); macros = collections.Counter()
shared = 0
for i, c in enumerate(cells):
    if c[3]:
        u = c[2] or 'top'
        count[u] += 1
        if c[0].startswith('DFF'): flops[u] += 1
        else: macros[u] += 1
        continue
    m = fanout_mask(i)
    if bin(m).count('1') != 1:
        m2 = fanin_mask(i)
        if bin(m2).count('1') == 1: m = m2
        elif m and m2 and bin(m & m2).count('1') == 1: m = m & m2
    if bin(m).count('1') == 1:
        u = UNITS[m.bit_length() - 1]
        count[u] += 1
    else:
        count['shared'] += 1
total = sum(count.values())
print('total', total, 'flops', sum(flops.values()), 'macros', sum(macros.values()))
for u in UNITS + ['top', 'shared']:
    print(f'{u:12s} cells {count[u]:8d} flops {flops[u]:7d} macros {macros[u]:3d}')
