import cocotb

from tb.defs import D
from tb.scenarios import line_addr

from race_checks import Verdicts
from test_top_wb_turn import (FAST_GRANT, FROM_WRITEBACK, NEW_TAG, NO_ACK, QUIET_TIMEOUT,
                              SLOW_GRANT, TURNOVER_HOLDS, Turn, bound_for, calibrate, start,
                              turn_case)

BENCH = dict(toplevel="rfa_top", sources=["rtl/rfa.f"],
             parameters={"ENABLE_FP": 1, "ENABLE_CAS128": 1, "ENABLE_SYNC": 1},
             defines={}, sva=True, timeout_s=1800)
NAME = "top_wb_snoop"


# SNOOP OF THE VICTIM

KINDS = (D.SNP_INV_RET_DIRTY, D.SNP_CLEAN_INV)
KIND_NAMES = {D.SNP_CLEAN_INV: "CLEAN_INV", D.SNP_INV_RET_DIRTY: "INV_RET_DIRTY"}


def snoop_checks(env, channel, turn, victim, sent):
    """One answer for the snoop. When the victim was written back, the answer from the
    writeback slot carries the WRITEBACK's data and dirty flag (Snoops)."""
    def check():
        errors = []
        if not sent:
            return ["the snoop was not sent, the home did not record the victim as owned"]
        answers = [leave for leave in channel.of_line(victim, turn.base)
                   if leave.what == "snoop answer"]
        writebacks = [leave for leave in channel.of_line(victim, turn.base)
                      if leave.what == "WRITEBACK"]
        if len(answers) != 1:
            return [f"{len(answers)} snoop answers for the victim, one expected"]
        answer = answers[0]
        if writebacks and answer.image is not None:
            written = writebacks[0]
            if answer.image != written.image or answer.dirty != written.dirty:
                errors.append(f"snoop answer at {answer.first} and WRITEBACK at "
                              f"{written.first} of the victim differ in data or dirty flag")
        return errors
    return check


@cocotb.test()
async def test_victim_snoop_fast_grant(dut):
    """A full cache with GRANT after 8 cycles and WB_ACK after 300. A snoop of the victim
    every second cycle from the miss to the last cycle in which the home owns it (so it
    meets the pick and the pending read-out), and a snoop the home sends as the
    WRITEBACK arrives, held on s_snp 0 to 64 cycles, so it meets the slot waiting for
    WB_ACK."""
    await snoop_sweep(dut, 903, FAST_GRANT)


@cocotb.test()
async def test_victim_snoop_slow_grant(dut):
    """The same with GRANT after 160 cycles and WB_ACK after 1."""
    await snoop_sweep(dut, 904, SLOW_GRANT)


async def snoop_sweep(dut, seed, profile):
    env, channel = await start(dut, seed, profile, NAME)
    turn = Turn(env, channel)
    bound = bound_for(profile)
    victim, written = await calibrate(env, channel, turn, profile, bound)
    verdicts = Verdicts(env, f"victim snoop, {profile[0]}")
    serial = 0

    # The home stops owning the victim when the WRITEBACK's last beat is in, one cycle
    # after beat 0, so the sweep ends there
    for offset in range(0, written + 2, 2):
        kind = KINDS[serial % 2]
        serial += 1
        label = f"{KIND_NAMES[kind]} {offset:+d} from the miss"

        def place(turn, offset=offset, kind=kind):
            sent = []

            def snoop():
                if env.home.snoop(env.cycle, victim, kind):
                    sent.append(env.cycle)
            env.at(turn.miss_at + offset, snoop)
            return snoop_checks(env, channel, turn, victim, sent)
        await verdicts.guard(label, turn_case(env, channel, verdicts, turn, profile, bound,
                                              victim, label, place))

    for kind in KINDS:
        for hold in FROM_WRITEBACK:
            label = f"{KIND_NAMES[kind]} sent at the victim's WRITEBACK, held {hold} cycles"

            def place(turn, hold=hold, kind=kind):
                sent = []

                def seen(cycle, line):
                    # The home still owns the line while beat 0 is in, so the snoop is
                    # legal. Holding its flit models a slow s_snp, and the home then
                    # withholds WB_ACK until it is answered.
                    if line != victim or not env.home.snoop(cycle, victim, kind):
                        return
                    sent.append(cycle)
                    if hold:
                        flit = env.home.snoop_out.pop()
                        env.at(cycle + hold, lambda: env.home.snoop_out.append(flit))
                turn.on_writeback = seen
                return snoop_checks(env, channel, turn, victim, sent)
            await verdicts.guard(label, turn_case(env, channel, verdicts, turn, profile,
                                                  bound, victim, label, place))
    verdicts.close()


TURNOVER_SETS = range(48, 64)
TURNOVER_RIDS = range(64, 80)


@cocotb.test()
async def test_victim_snoop_slot_turnover(dut):
    """The snoop of the victim sent as its WRITEBACK arrives and held on s_snp 16 to 250
    cycles, while misses of 16 other sets start in the cycles after the WRITEBACK, so
    miss buffers and writeback slots turn over with the victim's slot still waiting for
    its WB_ACK. The answer must carry the victim's WRITEBACK data and dirty flag, and no
    slot may send a WRITEBACK again before its WB_ACK (port rules), under both home
    profiles."""
    env, channel = await start(dut, 910, FAST_GRANT, NAME)
    turn = Turn(env, channel)
    verdicts = Verdicts(env, "victim snoop and slot turnover")
    for profile in (FAST_GRANT, SLOW_GRANT):
        bound = bound_for(profile)
        victim, _ = await calibrate(env, channel, turn, profile, bound)
        for kind in KINDS:
            for hold in TURNOVER_HOLDS:
                label = f"{profile[0]}, {KIND_NAMES[kind]} held {hold} cycles"

                def place(turn, hold=hold, kind=kind):
                    sent = []

                    def seen(cycle, line):
                        if line != victim or not env.home.snoop(cycle, victim, kind):
                            return
                        sent.append(cycle)
                        flit = env.home.snoop_out.pop()
                        env.at(cycle + hold, lambda: env.home.snoop_out.append(flit))
                        for index, (rid, set_index) in enumerate(zip(TURNOVER_RIDS,
                                                                     TURNOVER_SETS)):
                            requester = env.requester(rid, timeout=QUIET_TIMEOUT,
                                                      ack_idle=NO_ACK)
                            env.at(cycle + 1 + index, lambda r=requester, s=set_index: r.push(
                                D.OP_ADD, D.SIZE_64, line_addr(s, NEW_TAG), 1))
                    turn.on_writeback = seen
                    return snoop_checks(env, channel, turn, victim, sent)
                await verdicts.guard(label, turn_case(env, channel, verdicts, turn, profile,
                                                      bound, victim, label, place))
    verdicts.close()
