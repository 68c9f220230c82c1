"""Unit test of bq_commit_check against the specification's "Commit check and swap".

A start pulse moves IDLE to CHECK on the next edge; CHECK takes SECTIONS + 2 cycles; a section
unstable at the scale of its own shadow SHIFT (|A2| < 2^SHIFT and |A1| < 2^SHIFT + A2 broken,
sections below SECTIONS only) returns to IDLE with cc_rejected = 1, a stable set waits in
SWAP_PENDING until seq_swap_ok, cc_swap = SWAP_PENDING and seq_swap_ok, and the swap edge clears
cc_rejected. cc_busy is "state not IDLE"; cc_group is ceil(SECTIONS/L) of the checked set.
Checked cycle by cycle; every verdict comes from the model, which takes the scale 2^SHIFT at
full width (no clamp).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from bqunit import DRIVE_DELAY_PS, Watchdog, pack, power_up, run_unit, set_rng, unit_params  # noqa: E402
from bq_model import C_A1, C_A2, NCOEF, commit_verdict, corner_shifts, triangle_corners  # noqa: E402

SEED_CORNERS = 0xB0E0001
SEED_RANDOM = 0xB0E0002
SEED_EXHAUSTIVE = 0xB0E0003
PARAMETER_SETS = {
    # Widest coefficients, three engines (G = 1 .. 3).
    "wide_l3": {"NSEC": 8, "L": 3, "BIN": 16, "BCOEFF": 24, "BDATA": 32, "BACC": 64, "BOUT": 16},
    # BCOEFF = 4 (F = 2), BACC = 14: every (A1, A2) pair is committed at every SHIFT.
    "narrow": {"NSEC": 2, "L": 2, "BIN": 8, "BCOEFF": 4, "BDATA": 8, "BACC": 14, "BOUT": 8},
}


class CheckBench:
    """Drives the commit check and compares every output with the specification each cycle."""

    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.rejected = 0
        self.cycle = 0
        self.swap_probability = 0.3
        self.coeffs = [[0] * NCOEF for _ in range(params.NSEC)]
        self.shifts = [params.F] * params.NSEC
        self.sections = params.NSEC

    def drive_shadow(self):
        flat = [value for row in self.coeffs for value in row]
        self.dut.regs_shadow_coeff.value = pack(flat, self.params.BCOEFF)
        self.dut.regs_shadow_shift.value = pack(self.shifts, self.params.SHW)
        self.dut.regs_shadow_sections.value = self.sections

    async def step(self, start=0, swap_ok=None):
        """Drive one cycle's inputs; return the outputs seen once they settle."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        await Timer(DRIVE_DELAY_PS, unit="ps")
        if swap_ok is None:
            swap_ok = int(self.rng.random() < self.swap_probability)
        dut.regs_commit_start.value = start
        dut.seq_swap_ok.value = swap_ok
        await ReadOnly()
        seen = {name: int(getattr(dut, name).value) for name in
                ("cc_busy", "cc_rejected", "cc_pending", "cc_swap", "cc_group")}
        seen["swap_ok"] = swap_ok
        await Timer(1, unit="ps")
        return seen

    def expect(self, seen, busy, pending, when):
        params = self.params
        assert seen["cc_busy"] == busy, f"cycle {self.cycle} ({when}): cc_busy {seen['cc_busy']}, expected {busy}"
        assert seen["cc_pending"] == pending, (
            f"cycle {self.cycle} ({when}): cc_pending {seen['cc_pending']}, expected {pending}")
        assert seen["cc_rejected"] == self.rejected, (
            f"cycle {self.cycle} ({when}): cc_rejected {seen['cc_rejected']}, expected {self.rejected}")
        swap = int(pending and seen["swap_ok"])
        assert seen["cc_swap"] == swap, f"cycle {self.cycle} ({when}): cc_swap {seen['cc_swap']}, expected {swap}"
        if pending:
            group = -(-self.sections // params.L)
            assert seen["cc_group"] == group, (
                f"cycle {self.cycle}: cc_group {seen['cc_group']}, expected ceil({self.sections}/{params.L}) = {group}")

    async def commit(self, coeffs, sections, shifts=None, swap_wait_limit=60):
        """One commit from IDLE (SHIFT = F in every section unless given); returns the verdict."""
        params = self.params
        self.coeffs = [list(row) for row in coeffs]
        self.shifts = list(shifts) if shifts is not None else [params.F] * params.NSEC
        self.sections = sections
        self.drive_shadow()
        accepted = commit_verdict(params, self.coeffs, sections, self.shifts)
        label = f"SECTIONS {sections}, SHIFT {self.shifts[:sections]}"
        seen = await self.step(start=1)
        self.expect(seen, busy=0, pending=0, when=f"start cycle, {label}")
        for index in range(sections + 2):
            seen = await self.step()
            self.expect(seen, busy=1, pending=0, when=f"check cycle {index}, {label}")
        if not accepted:
            self.rejected = 1
            seen = await self.step()
            self.expect(seen, busy=0, pending=0, when=f"after a rejection, {label}")
            return False
        for _ in range(swap_wait_limit):
            seen = await self.step()
            self.expect(seen, busy=1, pending=1, when=f"swap pending, {label}")
            if seen["swap_ok"]:
                break
        else:
            seen = await self.step(swap_ok=1)
            self.expect(seen, busy=1, pending=1, when=f"swap pending, {label}")
        self.rejected = 0
        seen = await self.step()
        self.expect(seen, busy=0, pending=0, when=f"after the swap, {label}")
        return True

    async def idle(self, cycles):
        for _ in range(cycles):
            seen = await self.step()
            self.expect(seen, busy=0, pending=0, when="idle")


def random_shift(params, rng):
    """A SHIFT in 0 .. BACC-1, near the corners half of the time."""
    if rng.random() < 0.5:
        return rng.choice(corner_shifts(params))
    return rng.randint(0, params.BACC - 1)


def random_pair(params, rng, shift):
    low, high = -(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1
    one = 1 << shift
    choice = rng.random()
    if choice < 0.4 and one - 1 <= high:
        a2 = rng.randint(-one + 1, one - 1)
        limit = min(one + a2 - 1, high)
        return rng.randint(-limit, limit), a2
    if choice < 0.7:
        a2 = rng.choice([one - 1, one, -(one - 1), -one, 0, rng.randint(low, high)])
        edge = one + a2
        a1 = rng.choice([edge - 1, edge, -(edge - 1), -edge, low, high])
        return max(low, min(high, a1)), max(low, min(high, a2))
    return rng.randint(low, high), rng.randint(low, high)


def random_rows(params, rng, shifts):
    rows = []
    for section in range(params.NSEC):
        row = [rng.randint(-(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1) for _ in range(NCOEF)]
        row[C_A1], row[C_A2] = random_pair(params, rng, shifts[section])
        rows.append(row)
    return rows


def stable_rows(params, rng):
    rows = random_rows(params, rng, [params.F] * params.NSEC)
    for row in rows:
        row[C_A1], row[C_A2] = 0, 0
    return rows


async def start(dut):
    params = unit_params()
    await power_up(dut, [dut.regs_commit_start, dut.seq_swap_ok])
    return params


@cocotb.test()
async def test_commit_check_corners(dut):
    """At SHIFT 0, F-1, F, F+1 and at the clamp (BCOEFF, BCOEFF+1, BACC-1): last stable and
    first unstable A1 and A2 and the field's corners in every section position, the other
    sections at random SHIFTs; unchecked sections past SECTIONS; the same integers judged at two
    SHIFTs; REJECTED held through a new check; swap waits for seq_swap_ok."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 200000, "test_commit_check_corners")
    rng = set_rng(SEED_CORNERS)
    bench = CheckBench(dut, params, rng)
    await bench.idle(3)
    verdicts = {True: 0, False: 0}
    for shift in corner_shifts(params):
        for section in range(params.NSEC):
            for _, a1, a2 in triangle_corners(params, shift):
                rows = stable_rows(params, rng)
                shifts = [random_shift(params, rng) for _ in range(params.NSEC)]
                shifts[section] = shift
                rows[section][C_A1], rows[section][C_A2] = a1, a2
                accepted = await bench.commit(rows, params.NSEC, shifts)
                verdicts[accepted] += 1
                await bench.idle(rng.randint(0, 2))
    assert verdicts[True] and verdicts[False], verdicts
    # Unstable sections at and past SECTIONS: only those below SECTIONS count.
    one = 1 << params.F
    for sections in range(1, params.NSEC + 1):
        rows = stable_rows(params, rng)
        for section in range(sections, params.NSEC):
            rows[section][C_A2] = one
        assert await bench.commit(rows, sections)
        rows[sections - 1][C_A2] = one
        assert not await bench.commit(rows, sections)
    # The same integers at two SHIFTs: A2 = 2^F is rejected at F and accepted at F + 1; A2 =
    # 2^(F-1) is accepted at F and rejected at F - 1.
    for section in range(params.NSEC):
        rows = stable_rows(params, rng)
        shifts = [params.F] * params.NSEC
        rows[section][C_A2] = one
        assert not await bench.commit(rows, params.NSEC, shifts)
        shifts[section] = params.F + 1
        assert await bench.commit(rows, params.NSEC, shifts)
        rows[section][C_A2] = one // 2
        shifts[section] = params.F
        assert await bench.commit(rows, params.NSEC, shifts)
        shifts[section] = params.F - 1
        assert not await bench.commit(rows, params.NSEC, shifts)
    # A long pending swap: seq_swap_ok stays low for a while.
    bench.swap_probability = 0.0
    assert await bench.commit(stable_rows(params, rng), params.NSEC, swap_wait_limit=40)
    bench.swap_probability = 0.3
    watchdog.cancel()


@cocotb.test()
async def test_commit_check_random(dut):
    """Random sets, SHIFTs and SECTIONS, random seq_swap_ok, resets in CHECK and in
    SWAP_PENDING."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 40000, "test_commit_check_random")
    rng = set_rng(SEED_RANDOM)
    bench = CheckBench(dut, params, rng)
    await bench.idle(2)
    verdicts = []
    for round_index in range(120):
        shifts = [random_shift(params, rng) for _ in range(params.NSEC)]
        rows = random_rows(params, rng, shifts)
        sections = rng.randint(1, params.NSEC)
        if round_index in (40, 80):
            # Reset in the middle of CHECK (40) or of SWAP_PENDING (80).
            rows = stable_rows(params, rng)
            bench.coeffs, bench.sections = rows, sections
            bench.shifts = [params.F] * params.NSEC
            bench.drive_shadow()
            bench.swap_probability = 0.0
            await bench.step(start=1)
            for _ in range(2 if round_index == 40 else sections + 5):
                await bench.step()
            dut.rst_n.value = 0
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.cc_busy.value) == 0 and int(dut.cc_pending.value) == 0 and \
                int(dut.cc_rejected.value) == 0, "cc state not cleared by reset"
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 1
            bench.rejected = 0
            bench.swap_probability = 0.3
            await bench.idle(2)
            continue
        verdicts.append(await bench.commit(rows, sections, shifts))
        await bench.idle(rng.randint(0, 3))
    assert any(verdicts) and not all(verdicts), "random sets were all accepted or all rejected"
    watchdog.cancel()


@cocotb.test()
async def test_commit_check_exhaustive(dut):
    """At BCOEFF <= 6 every (A1, A2) pair in section 0 at every SHIFT 0 .. BACC-1 against the
    model's triangle; at a wider BCOEFF the field's ends and the edges at the corner SHIFTs."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 400000, "test_commit_check_exhaustive")
    rng = set_rng(SEED_EXHAUSTIVE)
    bench = CheckBench(dut, params, rng)
    bench.swap_probability = 1.0
    await bench.idle(2)
    low, high = -(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1
    if params.BCOEFF > 6:
        shifts = corner_shifts(params)
    else:
        shifts = range(params.BACC)
    count = 0
    for shift in shifts:
        if params.BCOEFF > 6:
            one = 1 << shift
            values = sorted({max(low, min(high, v)) for v in (low, -one, -1, 0, 1, one - 1, high)})
        else:
            values = range(low, high + 1)
        for a1 in values:
            for a2 in values:
                rows = stable_rows(params, rng)
                rows[0][C_A1], rows[0][C_A2] = a1, a2
                shift_row = [params.F] * params.NSEC
                shift_row[0] = shift
                await bench.commit(rows, 1, shift_row)
                count += 1
    dut._log.info("%d (SHIFT, A1, A2) triples committed", count)
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_bq_commit_check_sim(set_name):
    run_unit("bq_commit_check", set_name, PARAMETER_SETS[set_name])
