#!/usr/bin/env python3
"""Input traces from reset to the start states of sweeper.sby, for sim -r."""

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
OPC_CANCEL = 2
OPC_CLOSE = 5
CLASS_TIME = 0
CLASS_DAY = 1
MS = 1000000

# Steps of the traces below, taken from a simulation of them. The solver sees
# the state before the last step, with that step's inputs free, so the step
# after a trace is step 1 of the proof.
TICKS_CANCEL = 158
TICKS_LENGTH = 175
CLOSE_LENGTH = 159


def idle(**values):
    step = {name: 0 for name, _ in PORTS}
    step["rst_n"] = 1
    step.update(values)
    return step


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


def event(beat0, beat1, **values):
    return [idle(s_evt_tvalid=1, s_evt_tdata=beat0, **values),
            idle(s_evt_tvalid=1, s_evt_tdata=beat1, s_evt_tlast=1, **values)]


def insert(handle, order_class, expiry=0):
    return event(OPC_INSERT | order_class << 4 | handle << 8, expiry)


def filing(orders):
    steps = [idle() for _ in range(INIT_STEP)]
    steps[0]["rst_n"] = 0

    # CTRL.ENABLE in the cycle INIT_DONE rises
    for phase in range(3):
        steps.append(idle(apb_psel=1, apb_penable=int(phase > 0), apb_pwrite=1,
                          apb_paddr=REG_CTRL, apb_pwdata=1))

    for handle, order_class, expiry in orders:
        steps += insert(handle, order_class, expiry)

    # 80 idle cycles file every order and leave more than 64 since the last
    # event
    steps += [idle() for _ in range(80)]
    return steps


# Idle start. Handles 0 and 1 are for tick 1, handle 2 for tick 2 and
# handles 3 and 4 are DAY orders of bucket 0. cur and now_tick stay at 0, so
# the first tick edge of the proof can start a latency measurement.
five = [(0, CLASS_TIME, 1 * MS), (1, CLASS_TIME, 1 * MS), (2, CLASS_TIME, 2 * MS),
        (3, CLASS_DAY, 0), (4, CLASS_DAY, 0)]
write("sweeper_start.yw", filing(five))

# Ticks start. Handle 5 joins handle 2 in tick 2. time_ns goes to 2 ms with
# TREADY high, the two requests of tick 1 are sent and left unanswered, and the
# trace stops just before the request of handle 2 rises. The CANCEL of
# handle 2 is timed so that its kill comes in the cycle after that request is
# committed.
ticks = filing(five[:3] + [(5, CLASS_TIME, 2 * MS)] + five[3:])
while len(ticks) < TICKS_LENGTH:
    ticks.append(idle(time_ns=2 * MS, m_exp_tready=1))
ticks[TICKS_CANCEL:TICKS_CANCEL + 2] = event(OPC_CANCEL | 2 << 8, 0, time_ns=2 * MS,
                                             m_exp_tready=1)
write("sweeper_ticks.yw", ticks)

# Close start. The two DAY orders are filed alone, so that no TIME list can
# become due in the proof. A CLOSE of bucket 0 with close time 0 is late, so
# its list is due at once, and the trace stops just before the request of
# handle 3 rises.
close = filing(five[3:])
close += event(OPC_CLOSE, 0, m_exp_tready=1)
while len(close) < CLOSE_LENGTH:
    close.append(idle(m_exp_tready=1))
write("sweeper_close.yw", close)
