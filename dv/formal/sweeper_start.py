#!/usr/bin/env python3
"""Writes sweeper_start.yw, the input trace that takes mg_sweeper from reset
to the start state of sweeper.sby, as a Yosys witness file for sim -r."""

PORTS = [
    ("rst_n", 1),
    ("time_ns", 64),
    ("s_evt_tvalid", 1),
    ("s_evt_tdata", 64),
    ("s_evt_tlast", 1),
    ("m_exp_tready", 1),
    ("s_rsp_tvalid", 1),
    ("s_rsp_tdata", 32),
    ("apb_psel", 1),
    ("apb_penable", 1),
    ("apb_pwrite", 1),
    ("apb_paddr", 12),
    ("apb_pwdata", 32),
]

# INIT_DONE is first high in this step at the small size
INIT_STEP = 34
REG_CTRL = 0x008
OPC_INSERT = 1
CLASS_TIME = 0
CLASS_DAY = 1


def idle():
    values = {name: 0 for name, _ in PORTS}
    values["rst_n"] = 1
    return values


def bits(values):
    # The first signal takes the last characters, each signal MSB first
    return "".join(format(values[name], "0%db" % width) for name, width in reversed(PORTS))


def write(path, steps):
    lines = [
        "{",
        '  "format": "Yosys Witness Trace",',
        '  "generator": "sweeper_start.py",',
        '  "clocks": [',
        '    {"path": ["\\\\clk"], "edge": "posedge", "offset": 0}',
        "  ],",
        '  "signals": [',
    ]
    for index, (name, width) in enumerate(PORTS):
        comma = "," if index < len(PORTS) - 1 else ""
        lines.append('    {"path": ["\\\\%s"], "width": %d, "offset": 0, "init_only": false}%s'
                     % (name, width, comma))
    lines += ["  ],", '  "steps": [']
    for index, values in enumerate(steps):
        comma = "," if index < len(steps) - 1 else ""
        lines.append('    {"bits": "%s"}%s' % (bits(values), comma))
    lines += ["  ]", "}"]
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


def event(beat0, beat1):
    return [dict(idle(), s_evt_tvalid=1, s_evt_tdata=beat0),
            dict(idle(), s_evt_tvalid=1, s_evt_tdata=beat1, s_evt_tlast=1)]


def insert(handle, order_class, expiry=0):
    return event(OPC_INSERT | order_class << 4 | handle << 8, expiry)


# Reset and the init pass, then CTRL.ENABLE and five orders with time_ns at 0:
# handles 0 and 1 for tick 1, handle 2 for tick 2 and handles 3 and 4 as DAY
# orders of bucket 0. The 80 idle cycles behind them file every order and
# leave more than 64 cycles since the last event, so the first tick edge of
# the proof can start a latency measurement.
steps = [idle() for _ in range(INIT_STEP)]
steps[0]["rst_n"] = 0
for phase in range(3):
    steps.append(dict(idle(), apb_psel=1, apb_penable=int(phase > 0), apb_pwrite=1,
                      apb_paddr=REG_CTRL, apb_pwdata=1))
steps += insert(0, CLASS_TIME, 1000000)
steps += insert(1, CLASS_TIME, 1000000)
steps += insert(2, CLASS_TIME, 2000000)
steps += insert(3, CLASS_DAY)
steps += insert(4, CLASS_DAY)
steps += [idle() for _ in range(80)]
write("sweeper_start.yw", steps)
