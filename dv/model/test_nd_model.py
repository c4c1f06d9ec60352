"""Hand-worked checks of the reference model."""

import io
import os
import sys
import tempfile
import types
import unittest
import zlib
from contextlib import redirect_stdout

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import nd_check as c  # noqa: E402
import nd_loss  # noqa: E402
import nd_model as m  # noqa: E402
import nd_ni  # noqa: E402
import nd_records as r  # noqa: E402
import nd_sequencer as seq  # noqa: E402
import nd_share  # noqa: E402
import nd_stream  # noqa: E402


class Env:
    """Fixed configuration for the unit checks."""

    def __init__(self, filters=None, dbg=True, sec=False, stats=(False, 0, 0, 0)):
        self.cfg = filters or [m.FilterConfig() for _ in range(m.NUM_FILTERS)]
        while len(self.cfg) < m.NUM_FILTERS:
            self.cfg.append(m.FilterConfig())
        self.dbg = dbg
        self.sec = sec
        self.stat = stats

    def filters(self, port, cycle):
        return self.cfg

    def dbg_en(self, cycle):
        return self.dbg

    def sec_en(self, cycle):
        return self.sec

    def stats(self, port, cycle):
        return self.stat


def txn(write=False, ident=0, addr=0, length=0, size=3, burst=1, prot=2, issue=0, done=0):
    t = m.Txn(0, write, ident, addr, length, size, burst, prot, issue)
    t.done = done
    return t


class BeatAddresses(unittest.TestCase):
    def test_incr_aligned(self):
        self.assertEqual(m.beat_addresses(0x1000, 3, 3, m.BURST_INCR), [0x1000, 0x1008, 0x1010, 0x1018])

    def test_incr_unaligned_start(self):
        # first beat keeps the unaligned address, later beats are aligned
        self.assertEqual(m.beat_addresses(0x1003, 2, 3, m.BURST_INCR), [0x1003, 0x1008, 0x1010])

    def test_incr_narrow(self):
        self.assertEqual(m.beat_addresses(0x2001, 3, 1, m.BURST_INCR), [0x2001, 0x2002, 0x2004, 0x2006])

    def test_fixed(self):
        self.assertEqual(m.beat_addresses(0x3004, 3, 2, m.BURST_FIXED), [0x3004] * 4)

    def test_wrap4_of_8_bytes(self):
        # 4 beats of 8 bytes wrap inside 0x20-byte container 0x40..0x5F
        self.assertEqual(m.beat_addresses(0x50, 3, 3, m.BURST_WRAP), [0x50, 0x58, 0x40, 0x48])

    def test_wrap_narrow(self):
        # 8 beats of 2 bytes in 0x10-byte container 0x100..0x10F
        self.assertEqual(m.beat_addresses(0x10C, 7, 1, m.BURST_WRAP),
                         [0x10C, 0x10E, 0x100, 0x102, 0x104, 0x106, 0x108, 0x10A])

    def test_wrap_start_at_lower(self):
        self.assertEqual(m.beat_addresses(0x80, 1, 3, m.BURST_WRAP), [0x80, 0x88])


class FilterRules(unittest.TestCase):
    def test_address_inclusive(self):
        cfg = m.FilterConfig(en=True, addr_en=True, addr_lo=0x100, addr_hi=0x1FF)
        f = m.FilterModel(cfg)
        self.assertTrue(f.address_ok(0x100))
        self.assertTrue(f.address_ok(0x1FF))
        self.assertFalse(f.address_ok(0x200))
        self.assertFalse(f.address_ok(0xFF))

    def test_any_beat_address_at_command(self):
        # beats at 0xFF0, 0xFF8, 0x1000, 0x1008: the third is in range
        cfg = m.FilterConfig(en=True, addr_en=True, addr_lo=0x1000, addr_hi=0x1FFF)
        self.assertTrue(m.FilterModel(cfg).command_match(txn(addr=0x0FF0, length=3), True, True))
        self.assertFalse(m.FilterModel(cfg).command_match(txn(addr=0x0FF0, length=1), True, True))
        # a WRAP burst reaches back below its start address
        wrap = txn(addr=0x1008, length=3, burst=m.BURST_WRAP)
        low = m.FilterConfig(en=True, addr_en=True, addr_lo=0x1000, addr_hi=0x1000)
        self.assertTrue(m.FilterModel(low).command_match(wrap, True, True))
        fixed = txn(addr=0x0FF0, length=3, burst=m.BURST_FIXED)
        self.assertFalse(m.FilterModel(cfg).command_match(fixed, True, True))

    def test_enable_required(self):
        cfg = m.FilterConfig(en=False)
        self.assertFalse(m.FilterModel(cfg).command_match(txn(), True, True))
        cfg.en = True
        self.assertTrue(m.FilterModel(cfg).command_match(txn(), True, True))
        self.assertFalse(m.FilterModel(cfg).command_match(txn(), False, True))

    def test_id_prot_dir_masks(self):
        cfg = m.FilterConfig(en=True, id_en=True, id_val=0x25, id_mask=0x0F,
                             prot_en=True, prot_val=0b011, prot_mask=0b001,
                             dir_en=True, dir_write=True)
        f = m.FilterModel(cfg)
        self.assertTrue(f.command_match(txn(write=True, ident=0x15, prot=0b111), True, True))
        self.assertFalse(f.command_match(txn(write=True, ident=0x14, prot=0b111), True, True))
        self.assertFalse(f.command_match(txn(write=True, ident=0x15, prot=0b110), True, True))
        self.assertFalse(f.command_match(txn(write=False, ident=0x15, prot=0b111), True, True))

    def test_data_mask_full_bus(self):
        cfg = m.FilterConfig(en=True, data_en=True, data_val=0xDEAD00000000BEEF, data_mask=0xFFFF00000000FFFF)
        f = m.FilterModel(cfg)
        self.assertTrue(f.data_ok(0xDEAD12345678BEEF))
        self.assertFalse(f.data_ok(0xDEAD12345678BEEE))

    def test_secure_without_secure_debug(self):
        addr_cfg = m.FilterConfig(en=True, addr_en=True, addr_lo=0, addr_hi=0xFFFFFFFF)
        id_cfg = m.FilterConfig(en=True, id_en=True, id_mask=0)
        secure = txn(prot=0b000)
        self.assertFalse(m.FilterModel(addr_cfg).command_match(secure, True, False))
        self.assertTrue(m.FilterModel(addr_cfg).command_match(secure, True, True))
        self.assertTrue(m.FilterModel(id_cfg).command_match(secure, True, False))

    def test_bundle_round_trip(self):
        cfg = m.FilterConfig(en=True, addr_en=True, data_en=True, id_en=True, dir_en=True, prot_en=True,
                             dir_write=True, prot_val=5, prot_mask=3, id_val=0x2A, id_mask=0x3F,
                             addr_lo=0x1234, addr_hi=0xFFFF0000, data_val=0x0123456789ABCDEF,
                             data_mask=0xFFFF0000FFFF0000, action=0b1011, thresh=7, trace_en=True)
        value = cfg.to_bundle()
        self.assertEqual((value >> 221) & 0xFFFFFFFF, 7)
        self.assertEqual((value >> 253) & 1, 1)
        self.assertEqual(m.FilterConfig.from_bundle(value), cfg)


class Pairing(unittest.TestCase):
    def test_match_at_command_and_data(self):
        cmd = m.FilterConfig(en=True, dir_en=True, dir_write=False)
        dat = m.FilterConfig(en=True, data_en=True, data_val=0x55, data_mask=0xFF)
        port = m.PortModel(0, Env([cmd, dat]))
        port.on_ar(10, 3, 0x100, 2, 3, m.BURST_INCR, 2)
        port.on_r(14, 3, 0x11, 0, 0)
        port.on_r(15, 3, 0x55, 0, 0)
        port.on_r(16, 3, 0x55, 0, 1)
        t = port.completions[0]
        self.assertEqual(t.match_cycle[:2], [10, 15])
        self.assertEqual(t.done, 16)
        self.assertEqual(len([x for x in port.matches if x.filt == 1]), 1)

    def test_early_write_matches_at_aw(self):
        dat = m.FilterConfig(en=True, data_en=True, data_mask=0xFF, data_val=0x22,
                             addr_en=True, addr_lo=0x208, addr_hi=0x208)
        port = m.PortModel(0, Env([dat]))
        port.on_w(5, 0x11, 0xFF, 0)
        port.on_w(6, 0x22, 0xFF, 1)
        port.on_aw(9, 1, 0x200, 1, 3, m.BURST_INCR, 2)
        port.on_b(12, 1, 0)
        self.assertEqual(port.completions[0].match_cycle[0], 9)
        self.assertEqual(port.completions[0].first_data, 0x11)

    def test_data_beat_address_checked(self):
        dat = m.FilterConfig(en=True, data_en=True, data_mask=0xFF, data_val=0x22,
                             addr_en=True, addr_lo=0x200, addr_hi=0x200)
        port = m.PortModel(0, Env([dat]))
        port.on_w(5, 0x11, 0xFF, 0)
        port.on_w(6, 0x22, 0xFF, 1)
        port.on_aw(9, 1, 0x200, 1, 3, m.BURST_INCR, 2)
        self.assertIsNone(port.writes[0].match_cycle[0])

    def test_w_in_aw_order_and_b_by_id(self):
        port = m.PortModel(0, Env())
        port.on_aw(1, 1, 0x0, 0, 3, 1, 2)
        port.on_aw(2, 2, 0x8, 1, 3, 1, 2)
        port.on_w(3, 0xA, 0xFF, 1)
        port.on_w(4, 0xB, 0xFF, 0)
        port.on_w(5, 0xC, 0xFF, 1)
        port.on_b(7, 2, 1)
        port.on_b(8, 1, 0)
        first, second = port.completions
        self.assertEqual((first.ident, first.first_data, first.done, first.resp), (2, 0xB, 7, 1))
        self.assertEqual((second.ident, second.first_data, second.done), (1, 0xA, 8))

    def test_r_oldest_with_id_interleaved(self):
        port = m.PortModel(0, Env())
        port.on_ar(1, 4, 0x0, 1, 3, 1, 2)
        port.on_ar(2, 5, 0x100, 0, 3, 1, 2)
        port.on_ar(3, 4, 0x200, 0, 3, 1, 2)
        port.on_r(5, 4, 1, 0, 0)
        port.on_r(6, 5, 2, 0, 1)
        port.on_r(7, 4, 3, 0, 1)
        port.on_r(8, 4, 4, 0, 1)
        addrs = [(t.addr, t.done) for t in port.completions]
        self.assertEqual(addrs, [(0x100, 6), (0x0, 7), (0x200, 8)])

    def test_table_overflow_untracked(self):
        cmd = m.FilterConfig(en=True, trace_en=True)
        dat = m.FilterConfig(en=True, data_en=True, data_mask=0, trace_en=True)
        port = m.PortModel(0, Env([cmd, dat]), num_outstanding=2)
        port.on_ar(1, 1, 0, 0, 3, 1, 2)
        port.on_ar(2, 1, 8, 0, 3, 1, 2)
        port.on_ar(3, 1, 16, 0, 3, 1, 2)
        self.assertEqual([t.tracked for t in port.reads], [True, True, False])
        self.assertEqual([t.addr for _, t in port.untracked_lost], [16])
        port.on_r(5, 1, 0, 0, 1)           # entry reusable from cycle 7
        port.on_ar(6, 1, 24, 0, 3, 1, 2)
        port.on_ar(7, 1, 32, 0, 3, 1, 2)
        self.assertEqual([t.tracked for t in port.all_txns[3:]], [False, True])
        for cycle in (8, 9, 10, 11):
            port.on_r(cycle, 1, 0, 0, 1)
        self.assertEqual([t.addr for t in port.completions], [0, 8, 16, 24, 32])
        # the command filter matched all five, the data filter only the tracked three
        per_filter = [sorted(x.txn.addr for x in port.matches if x.filt == f) for f in (0, 1)]
        self.assertEqual(per_filter, [[0, 8, 16, 24, 32], [0, 8, 32]])
        self.assertEqual([t.traced for t in port.completions], [True, True, False, False, True])

    def test_aw_wins_last_entry(self):
        port = m.PortModel(0, Env(), num_outstanding=1)
        port.on_aw(4, 1, 0, 0, 3, 1, 2)
        port.on_ar(4, 1, 0, 0, 3, 1, 2)
        self.assertEqual((port.writes[0].tracked, port.reads[0].tracked), (True, False))

    def test_early_bursts_four_slots(self):
        port = m.PortModel(0, Env())
        for burst in range(5):
            port.on_w(10 + burst, burst, 0xFF, 1)
        for burst in range(5):
            port.on_aw(20 + burst, burst, 0x100 * burst, 0, 3, 1, 2)
        self.assertEqual([t.tracked for t in port.writes], [True, True, True, True, False])

    def test_early_beats_256(self):
        port = m.PortModel(0, Env())
        cycle = 1
        for beat in range(200):
            port.on_w(cycle, beat, 0xFF, beat == 199)
            cycle += 1
        for beat in range(100):
            port.on_w(cycle, beat, 0xFF, beat == 99)
            cycle += 1
        port.on_aw(cycle, 1, 0, 199, 3, 1, 2)
        port.on_aw(cycle + 1, 2, 0, 99, 3, 1, 2)
        self.assertEqual([t.tracked for t in port.writes], [True, False])
        # the first AW's 200 beats are free from the cycle after it, so a new burst fits
        port.on_w(cycle + 2, 7, 0xFF, 1)
        port.on_aw(cycle + 3, 3, 0, 0, 3, 1, 2)
        self.assertTrue(port.writes[2].tracked)

    def test_fn_reset_loses_traced(self):
        cmd = m.FilterConfig(en=True, trace_en=True)
        port = m.PortModel(0, Env([cmd]))
        port.on_ar(1, 1, 0, 0, 3, 1, 2)
        port.on_aw(1, 2, 0, 0, 3, 1, 2)
        port.on_w(2, 0, 0xFF, 1)
        port.on_ar(8, 3, 0x40, 0, 3, 1, 2)
        port.on_b(8, 2, 0)                      # presented in cycle 0, a record or an encoder loss
        port.on_ar(9, 4, 0x80, 0, 3, 1, 2)    # the last edge before the fall, its match leaves in cycle 1
        port.on_r(9, 1, 0, 0, 1)                # presented in cycle 1
        port.on_fn_reset(10)
        self.assertEqual(sorted(t.ident for _, t in port.reset_lost), [3, 4])
        self.assertEqual([t.ident for t in port.completions], [2, 1])
        self.assertEqual([x.txn.ident for x in port.matches], [1, 2, 3, 4])
        self.assertTrue(port.idle())

    def test_dbg_reset_drops_matches_in_flight(self):
        port = m.PortModel(0, Env([m.FilterConfig(en=True)]))
        port.on_ar(6, 1, 0, 0, 3, 1, 2)
        port.on_ar(7, 2, 0, 0, 3, 1, 2)     # reaches the event unit in the reset cycle
        port.on_ar(9, 3, 0, 0, 3, 1, 2)
        late = port.on_dbg_reset(10)
        self.assertEqual([x.txn.ident for x in late], [2, 3])
        self.assertEqual([x.dropped for x in port.matches], [False, True, True])
        self.assertEqual(len(port.reads), 3)

    def test_dbg_reset_old_entries(self):
        # fall logged in cycle 10, release in 14: cycle L+1 is log 16 and the last old command
        traced = m.FilterConfig(en=True, trace_en=True)
        data = m.FilterConfig(en=True, data_en=True, data_val=0xAB, data_mask=0xFF, trace_en=True)
        env = Env([traced, data])
        port = m.PortModel(0, env)
        port.on_ar(5, 1, 0x100, 1, 3, 1, 2)
        port.on_dbg_reset(10)
        port.age_entries()
        port.on_ar(11, 2, 0x200, 0, 3, 1, 2)
        port.new_session(14)
        port.on_ar(16, 3, 0x300, 0, 3, 1, 2)
        port.on_ar(17, 4, 0x400, 0, 3, 1, 2)
        port.on_ar(19, 5, 0x500, 0, 3, 1, 2)
        port.on_r(20, 1, 0xAB, 0, 0)
        port.on_r(21, 1, 0xAB, 0, 1)
        port.on_r(22, 2, 0xAB, 0, 1)
        port.on_r(23, 3, 0xAB, 0, 1)
        port.on_r(24, 4, 0xAB, 0, 1)
        port.on_r(25, 5, 0xAB, 0, 1)
        self.assertEqual([t.stale for t in port.completions], [True, True, True, False, False])
        self.assertEqual([t.traced for t in port.completions], [False, False, False, True, True])
        self.assertFalse(any(x.txn.stale for x in port.matches if x.filt == 1))
        self.assertEqual(sorted(x.txn.ident for x in port.matches if x.filt == 1), [4, 5])
        ev = m.EventModel(0, env)
        for txn in port.completions:
            ev.on_completion(txn.done, txn)
        self.assertEqual((ev.read.count, ev.crc_count), (2, 2))
        self.assertEqual(ev.read.total, (24 - 17) + (25 - 19))

    def test_dbg_reset_commands_in_the_window_are_old(self):
        port = m.PortModel(0, Env([m.FilterConfig(en=True)]))
        port.age_entries()
        port.on_aw(12, 1, 0, 0, 3, 1, 2)
        port.on_aw(40, 2, 0, 0, 3, 1, 2)
        port.new_session(41)
        port.on_aw(43, 3, 0, 0, 3, 1, 2)
        port.on_aw(44, 4, 0, 0, 3, 1, 2)
        self.assertEqual([t.stale for t in port.writes], [True, True, True, False])

    def test_fn_reset_skips_old_entries(self):
        port = m.PortModel(0, Env([m.FilterConfig(en=True, trace_en=True)]))
        port.on_ar(5, 1, 0, 0, 3, 1, 2)
        port.age_entries()
        port.new_session(14)
        port.on_ar(30, 2, 0, 0, 3, 1, 2)
        port.on_fn_reset(40)
        self.assertEqual([t.ident for _, t in port.reset_lost], [2])


class Events(unittest.TestCase):
    def test_threshold_crossing(self):
        cfg = m.FilterConfig(en=True, thresh=3, action=1 << m.ACT_STOP)
        ev = m.EventModel(0, Env([cfg]))
        hit = lambda c: m.Match(c, 0, 0, None)
        ev.on_matches(10, [hit(10)])
        ev.on_matches(11, [hit(11)])
        self.assertEqual(ev.triggers, [])
        ev.on_matches(12, [hit(12), hit(12)])
        self.assertEqual([(t.cycle, t.filt) for t in ev.triggers], [(12, 0)])
        ev.on_matches(13, [hit(13)])
        self.assertEqual(len(ev.triggers), 1)
        self.assertEqual((ev.counts[0], ev.trig_status), (5, 1))

    def test_threshold_zero_never(self):
        ev = m.EventModel(0, Env([m.FilterConfig(en=True, thresh=0, action=1)]))
        ev.on_matches(1, [m.Match(1, 0, 0, None)])
        self.assertEqual((ev.triggers, ev.trig_status), ([], 0))

    def test_stop_latency(self):
        stop = m.StopModel()
        stop.trigger(m.Trigger(100, 3, 1, 1 << m.ACT_STOP))
        stop.trigger(m.Trigger(100, 4, 1, 1 << m.ACT_IRQ))
        self.assertEqual([(s.cycle, s.port) for s in stop.stops], [(106, 3)])

    def test_hist_bins(self):
        self.assertEqual(m.hist_bin(5, 10, 2), 0)
        self.assertEqual(m.hist_bin(10, 10, 2), 0)
        self.assertEqual(m.hist_bin(13, 10, 2), 0)
        self.assertEqual(m.hist_bin(14, 10, 2), 1)
        self.assertEqual(m.hist_bin(10 + 15 * 4, 10, 2), 15)
        self.assertEqual(m.hist_bin(10 ** 6, 10, 2), 15)
        self.assertEqual(m.hist_bin(7, 0, 0), 7)

    def test_latency_stats_and_filter_select(self):
        env = Env(stats=(True, 1, 0, 1))
        ev = m.EventModel(0, env)
        a = txn(issue=10, done=17)
        a.match_cycle[1] = 10
        b = txn(issue=10, done=40)
        ev.on_completion(17, a)
        ev.on_completion(40, b)
        self.assertEqual((ev.read.minimum, ev.read.maximum, ev.read.total, ev.read.count), (7, 7, 7, 1))
        self.assertEqual(ev.read.hist[3], 1)

    def test_crc_matches_zlib(self):
        self.assertEqual(zlib.crc32(b"123456789"), 0xCBF43926)
        t = txn(write=True, ident=0x21, addr=0x80001000, length=3, size=3, burst=1, prot=2, issue=1, done=9)
        t.beats.append((2, 0x1122334455667788))
        t.match_cycle[2] = 1
        # byte 6: resp 0, write, INCR, size 3 -> 0b00_1_01_011
        expected = bytes([0x00, 0x10, 0x00, 0x80, 0x21, 0x03, 0x2B, 0x04,
                          0x88, 0x77, 0x66, 0x55, 0x44, 0x33, 0x22, 0x11])
        self.assertEqual(m.crc_bytes(t), expected)
        u = txn(ident=0x3F, addr=0x10, length=0, size=2, burst=2, prot=2, issue=3, done=9)
        u.resp = 2
        u.beats.append((9, 0xFF))
        u.match_cycle[0] = 3
        u.match_cycle[3] = 3
        second = bytes([0x10, 0, 0, 0, 0x3F, 0x00, 0x80 | 0x10 | 0x02, 0x09,
                        0xFF, 0, 0, 0, 0, 0, 0, 0])
        self.assertEqual(m.crc_bytes(u), second)
        ev = m.EventModel(0, Env(sec=True))
        ev.on_completion(9, t)
        ev.on_completion(9, u)
        self.assertEqual(ev.crc, zlib.crc32(expected + second))
        self.assertEqual(ev.crc_count, 2)

    def test_crc_skips_unmatched(self):
        ev = m.EventModel(0, Env())
        t = txn(done=4)
        t.beats.append((4, 1))
        ev.on_completion(4, t)
        self.assertEqual((ev.crc, ev.crc_count, ev.read.count), (0, 0, 1))

    def test_crc_secure_redacted(self):
        t = txn(addr=0x1234, prot=0, done=3, ident=5)
        t.beats.append((3, 0xFFFF))
        t.match_cycle[0] = 0
        got = m.crc_bytes(t, sec_en=False)
        self.assertEqual(got[:4] + got[8:], bytes(12))
        self.assertEqual(got[4], 5)
        self.assertEqual(m.crc_bytes(t, sec_en=True)[8:10], bytes([0xFF, 0xFF]))


class Records(unittest.TestCase):
    def encode_sequence(self, txns, sec_en=False, trace_data=False):
        enc = m.EncoderModel(2)
        out = []
        for t in txns:
            record = enc.build(t, enc.full_required(t), sec_en, trace_data)
            enc.enter(record, t)
            out.append(record)
        return out

    def test_deltas(self):
        a = txn(addr=0x1000, issue=90, done=100)
        b = txn(addr=0x0FF8, issue=100, done=130, write=True)
        first, second = self.encode_sequence([a, b])
        self.assertEqual(first.kind, r.TYPE_FULL)
        self.assertEqual((first.time, first.addr, first.latency, first.tail), (100, 0x1000, 10, 0))
        self.assertEqual(second.kind, r.TYPE_COMPACT)
        self.assertEqual((second.tail, second.addr, second.latency), (30, 0xFFFFFFF8, 30))
        words = r.encode(second)
        self.assertEqual(words[0], 1 | (2 << 4) | (1 << 8) | (1 << 11) | (3 << 24) | (1 << 27) | (30 << 35))
        self.assertEqual(words[1], 0xFFFFFFF8 | (30 << 32))

    def test_secure_redaction(self):
        a = txn(addr=0x1000, done=10)
        s = txn(addr=0x5000, prot=0, done=20)
        s.beats.append((20, 0xABCD))
        c = txn(addr=0x1010, done=30)
        records = self.encode_sequence([a, s, c], sec_en=False, trace_data=True)
        self.assertTrue(records[1].redacted)
        self.assertFalse(records[1].secure)
        self.assertFalse(records[1].has_data)
        self.assertEqual(records[1].addr, 0)
        self.assertEqual(records[2].addr, 0x10)  # base still 0x1000
        records = self.encode_sequence([a, s], sec_en=True, trace_data=True)
        self.assertTrue(records[1].secure)
        self.assertEqual((records[1].addr, records[1].data, records[1].nwords()), (0x4000, 0xABCD, 3))

    def test_address_base_rules(self):
        # redacted first record: the next address-carrying record is still full
        s = txn(addr=0x5000, prot=0, done=10)
        a = txn(addr=0x1000, done=20)
        b = txn(addr=0x1010, done=30)
        kinds = [x.kind for x in self.encode_sequence([s, a, b], sec_en=False)]
        self.assertEqual(kinds, [r.TYPE_FULL, r.TYPE_FULL, r.TYPE_COMPACT])
        # a non-secure address never follows a secure base as a delta
        c = txn(addr=0x2000, done=40)
        s2 = txn(addr=0x9000, prot=0, done=50)
        d = txn(addr=0x2010, done=60)
        kinds = [x.kind for x in self.encode_sequence([c, s2, d], sec_en=True)]
        self.assertEqual(kinds, [r.TYPE_FULL, r.TYPE_COMPACT, r.TYPE_FULL])

    def test_full_every_256(self):
        txns = [txn(addr=8 * i, done=10 + i) for i in range(600)]
        kinds = [x.kind for x in self.encode_sequence(txns)]
        fulls = [i for i, k in enumerate(kinds) if k == r.TYPE_FULL]
        self.assertEqual(fulls, [0, 256, 512])

    def test_time_delta_overflow_forces_full(self):
        a = txn(done=10)
        b = txn(done=10 + r.TAIL_MAX)
        c = txn(done=11 + 2 * r.TAIL_MAX)
        kinds = [x.kind for x in self.encode_sequence([a, b, c])]
        self.assertEqual(kinds, [r.TYPE_FULL, r.TYPE_COMPACT, r.TYPE_FULL])

    def test_loss_accounting(self):
        enc = m.EncoderModel(1)
        a, b, c, d = (txn(addr=0x40 * i, done=10 * i + 5) for i in range(4))
        first = enc.build(a, enc.full_required(a), False, False)
        enc.enter(first, a)
        enc.lose()       # b did not fit
        enc.lose(2)      # two untracked traced commands
        third = enc.build(c, enc.full_required(c), False, False)
        self.assertEqual((third.kind, third.tail, third.addr), (r.TYPE_FULL, 3, 0x80))
        enc.enter(third, c)
        fourth = enc.build(d, enc.full_required(d), False, False)
        self.assertEqual((fourth.kind, fourth.tail, fourth.addr), (r.TYPE_COMPACT, 10, 0x40))

    def test_sync_answered_by_redacted_record(self):
        # the redacted answer gives no address base, so the next record with an address is full
        enc = m.EncoderModel(1)
        a = txn(addr=0x1000, done=10)
        s1 = txn(addr=0x5000, prot=0, done=20)
        s2 = txn(addr=0x5040, prot=0, done=30)
        b = txn(addr=0x1040, done=40)
        c = txn(addr=0x1080, done=50)
        kinds = []
        for t in (a, s1, s2, b, c):
            if t is s1:
                enc.sync()
            record = enc.build(t, enc.full_required(t, False), False, False)
            enc.enter(record, t)
            kinds.append((record.kind, record.redacted))
        self.assertEqual(kinds, [(r.TYPE_FULL, False), (r.TYPE_FULL, True), (r.TYPE_COMPACT, True),
                                 (r.TYPE_FULL, False), (r.TYPE_COMPACT, False)])

    def test_sync_answered_by_full_record(self):
        enc = m.EncoderModel(1)
        a, b, c = (txn(addr=0x40 * i, done=10 * i + 5) for i in range(3))
        enc.enter(enc.build(a, enc.full_required(a), False, False), a)
        enc.sync()
        second = enc.build(b, enc.full_required(b), False, False)
        enc.enter(second, b)
        third = enc.build(c, enc.full_required(c), False, False)
        self.assertEqual((second.kind, third.kind), (r.TYPE_FULL, r.TYPE_COMPACT))

    def test_full_after_loss_record(self):
        # a full record, then a standalone loss record: the losses it reports came later, so the next
        # record is full
        enc = m.EncoderModel(1)
        a, b = (txn(addr=0x40 * i, done=10 * i + 5) for i in range(2))
        enc.enter(enc.build(a, enc.full_required(a), False, False), a)
        loss = r.Record(kind=r.TYPE_LOSS)
        loss.time = 12
        enc.enter(loss)
        second = enc.build(b, enc.full_required(b), False, False)
        self.assertEqual((second.kind, second.tail), (r.TYPE_FULL, 0))


class PortStream(unittest.TestCase):
    """One port's decoded records against the model, without the log replay."""

    def checker(self, loss_events=(), fn_resets=()):
        chk = type("Chk", (), {})()
        chk.loss_events = [list(loss_events) if p == 3 else [] for p in range(c.NUM_PORTS)]
        chk.fn_resets = list(fn_resets)
        chk.dbg_changes = [(0, True)]
        chk.sec_changes = []
        chk.dbg_windows = []
        chk.record_context = {}
        chk.time_zero = 0
        chk.time_of = lambda cycle: cycle
        chk.checked = {}
        chk.count = lambda what, n=1: chk.checked.__setitem__(what, chk.checked.get(what, 0) + n)
        trace = c.TraceChecker(chk)
        trace.sync_budget = 1
        return trace

    @staticmethod
    def txns(*specs):
        out = []
        for seq, (addr, done, prot) in enumerate(specs):
            t = txn(addr=addr, issue=done - 10, done=done, prot=prot)
            t.seq = seq
            t.port = 3
            t.traced = True
            out.append(t)
        return out

    @staticmethod
    def records(txns, plan):
        """plan: per transaction, full, compact or None (lost), with the TAIL of full records."""
        enc = m.EncoderModel(3)
        out = []
        for t, (kind, tail) in zip(txns, plan):
            if kind is None:
                continue
            record = enc.build(t, kind == r.TYPE_FULL, False, False)
            if kind == r.TYPE_FULL:
                record.tail = tail
            record = r.decode_record(r.encode(record))
            enc.enter(record, t)
            out.append(record)
        return out

    @staticmethod
    def loss(time, count):
        return r.decode_record(r.encode(r.Record(kind=r.TYPE_LOSS, port=3, tail=count, time=time)))

    def test_losses_before_a_reset_leave_its_events(self):
        # Three records are lost ahead of a full record at 570, the last of them next to the
        # functional reset at 575, and two transactions open at the reset follow in a loss record.
        txns = self.txns((0x100, 517, 2), (0x140, 555, 2), (0x180, 560, 2), (0x1c0, 568, 2), (0x200, 570, 2))
        opened = self.txns((0x300, 0, 2), (0x340, 0, 2))
        events = [(575, t, True) for t in opened]
        plan = [(r.TYPE_FULL, 0), (None, 0), (None, 0), (None, 0), (r.TYPE_FULL, 3)]
        trace = self.checker(events, [575])
        trace.check_port(3, self.records(txns, plan) + [self.loss(609, 2)], txns)
        self.assertEqual(trace.failures, [])
        self.assertEqual(trace.loss_total[3], 5)

        # one more loss than the reset can explain
        trace = self.checker(events, [575])
        trace.check_port(3, self.records(txns, plan) + [self.loss(609, 3)], txns)
        self.assertTrue(any("cumulative losses" in f[1] for f in trace.failures), trace.failures)

    def reset_split(self, before, after):
        """A full record done in 571 carries before, the first one after a reset at 575 carries after.

        Two completions are lost ahead of 571, the one of 574 goes with the encoder flush, three
        transactions are open at the fall and two completions after the release are lost too.
        """
        txns = self.txns((0x100, 500, 2), (0x140, 566, 2), (0x180, 569, 2), (0x1c0, 571, 2),
                         (0x200, 574, 2), (0x240, 600, 2), (0x280, 605, 2), (0x2c0, 610, 2))
        opened = self.txns((0x300, 0, 2), (0x340, 0, 2), (0x380, 0, 2))
        for seq, t in enumerate(opened):
            t.seq = 100 + seq
        plan = [(r.TYPE_FULL, 0), (None, 0), (None, 0), (r.TYPE_FULL, before),
                (None, 0), (None, 0), (None, 0), (r.TYPE_FULL, after)]
        trace = self.checker([(575, t, True) for t in opened], [575])
        trace.chk.events = []
        trace.chk.seq_trace_fired = False
        trace.chk.trace_kind = "APB"
        trace.check_port(3, self.records(txns, plan), txns)
        return trace

    def test_reset_losses_after_the_release(self):
        # 2 skips before the reset, then 1 flushed + 3 open + 2 after the release
        trace = self.reset_split(2, 6)
        self.assertEqual(trace.failures, [])
        self.assertEqual(trace.loss_total[3], 8)

    def test_reset_losses_not_before_the_fall(self):
        # The record of 571 is built by cycle 1 of the reset, before the monitor reports its
        # count, so it cannot carry one of the open transactions.
        trace = self.reset_split(3, 5)
        self.assertTrue(any(f[0] == 571 and "cumulative losses in [2, 2]" in f[1] for f in trace.failures),
                        trace.failures)

        # the flushed completion of 574 is a loss as well
        trace = self.reset_split(2, 5)
        self.assertTrue(any(f[0] == 610 and "cumulative losses in [8, 8]" in f[1] for f in trace.failures),
                        trace.failures)
        trace = self.reset_split(2, 7)
        self.assertTrue(any(f[0] == 610 and "cumulative losses in [8, 8]" in f[1] for f in trace.failures),
                        trace.failures)

    def test_sync_answered_by_redacted_record(self):
        txns = self.txns((0x1000, 10, 2), (0x5000, 20, 0), (0x1040, 30, 2), (0x1080, 40, 2))
        plan = [(r.TYPE_FULL, 0), (r.TYPE_FULL, 0), (r.TYPE_FULL, 0), (r.TYPE_COMPACT, 0)]
        trace = self.checker()
        trace.check_port(3, self.records(txns, plan), txns)
        self.assertEqual(trace.failures, [])

        # a compact address delta after the redacted answer is not decodable from the sync point
        plan[2] = (r.TYPE_COMPACT, 0)
        trace = self.checker()
        trace.check_port(3, self.records(txns, plan), txns)
        self.assertTrue(any("full record" in f[1] for f in trace.failures), trace.failures)

        # a second unexplained full record is over the budget of one sync request
        plan = [(r.TYPE_FULL, 0), (r.TYPE_FULL, 0), (r.TYPE_FULL, 0), (r.TYPE_FULL, 0)]
        trace = self.checker()
        trace.check_port(3, self.records(txns, plan), txns)
        self.assertTrue(any("sync requests" in f[1] for f in trace.failures), trace.failures)


class Stream(unittest.TestCase):
    def test_round_trip_and_padding(self):
        records = []
        for i in range(40):
            x = r.Record(kind=r.TYPE_FULL if i % 7 == 0 else r.TYPE_COMPACT, port=i % 16,
                         write=bool(i & 1), has_data=bool(i % 3 == 0), resp=i & 3, length=i,
                         size=3, burst=1, ident=i, tail=i * 3, addr=0x1000 + i, latency=i + 1,
                         time=1000 + i, data=0xA5A5_0000_0000_0000 | i)
            records.append(x)
        records.append(r.Record(kind=r.TYPE_LOSS, port=5, tail=17, time=0xABCDEF))
        words = r.pack_blocks(records)
        stream = r.decode_stream(words)
        self.assertEqual(len(stream.records), len(records))
        for got, want in zip(stream.records, records):
            self.assertEqual(r.encode(got), r.encode(want))
        for got in stream.records:
            self.assertLessEqual(got.index % 64 + got.nwords(), 64)
        self.assertGreater(stream.pads, 0)

    def test_decode_from_block_boundary(self):
        records = [r.Record(kind=r.TYPE_COMPACT, port=1, tail=i, addr=i, latency=1) for i in range(100)]
        words = r.pack_blocks(records)
        stream = r.decode_stream(words[37:], start_index=37)
        self.assertEqual(stream.skipped_words, 27)
        self.assertEqual(stream.records[0].index, 64)
        self.assertEqual(stream.records[0].tail, 32)

    def test_crossing_record_rejected(self):
        words = [r.encode(r.Record(kind=r.TYPE_COMPACT, tail=1))[0]] * 0
        for _ in range(21):
            words += r.encode(r.Record(kind=r.TYPE_FULL, tail=1, time=2))
        words += r.encode(r.Record(kind=r.TYPE_FULL, tail=1, time=2))
        with self.assertRaises(r.RecordError):
            r.decode_stream(words)

    def test_pad_then_record_rejected(self):
        words = r.encode(r.Record(kind=r.TYPE_COMPACT, tail=1)) + [0] + r.encode(r.Record(kind=r.TYPE_COMPACT, tail=1))
        with self.assertRaises(r.RecordError):
            r.decode_stream(words)


class Checker(unittest.TestCase):
    """One read and one write on port 0, traced, with every value worked by hand."""

    CMDS = [
        "0 TEST hand 1",
        "1 DBGEN 1",
        "1 SPIDEN 0",
        "3 RST DBG 1",
        "10 APBW 1040 00000001 f 2 0",
        "12 APBW 1008 00000001 f 2 0",
        "14 APBW 0010 00000001 f 2 0",
        "16 APBW 0008 00000001 f 2 0",
        "60 APBR 1104 00000002 2 0",
        "62 APBR 0000 4e440100 2 0",
        "64 APBW 1100 00000001 f 2 0",
        "80 APBR 1124 00000007 2 0",
        "80 APBR 1138 00000005 2 0",
        "82 APBR 114c {crc:08x} 2 0",
    ]
    PORTS = [
        "30 0 AR 05 00001000 03 3 1 2",
        "34 0 R 05 000000000000aaaa 0 0",
        "35 0 R 05 0000000000000001 0 0",
        "36 0 R 05 0000000000000002 0 0",
        "37 0 R 05 0000000000000003 0 1",
        "40 0 AW 01 00002000 00 3 1 2",
        "40 0 W 0000000000001234 ff 1",
        "45 0 B 01 0",
    ]
    # time 0 is cycle 6: the read completes at time 31 and the write at 39
    TRACE = [0xAB030202, 31, 0x0000000700001000, 0x402B000901, 0x0000000500001000]
    CRC = zlib.crc32(bytes([0x00, 0x10, 0, 0, 0x05, 0x03, 0x0B, 0x01, 0xAA, 0xAA, 0, 0, 0, 0, 0, 0,
                            0x00, 0x20, 0, 0, 0x01, 0x00, 0x2B, 0x01, 0x34, 0x12, 0, 0, 0, 0, 0, 0]))

    def run_checker(self, cmds, ports, trace, verbose=False):
        with tempfile.TemporaryDirectory() as logdir:
            with open(os.path.join(logdir, "cmds.log"), "w") as handle:
                handle.write("\n".join(cmds) + "\n")
            with open(os.path.join(logdir, "ports.log"), "w") as handle:
                handle.write("\n".join(ports) + "\n")
            with open(os.path.join(logdir, "trace.log"), "w") as handle:
                handle.write("".join("APB %03x %016x\n" % (i, w) for i, w in enumerate(trace)))
            sys.argv = ["nd_check.py", "--logdir", logdir, "--test", "hand", "--no-valid-log"] + ["--verbose"] * verbose
            out = io.StringIO()
            with redirect_stdout(out):
                status = c.main()
        return status, out.getvalue()

    def cmds(self):
        return [line.format(crc=self.CRC) for line in self.CMDS]

    def test_pass(self):
        status, out = self.run_checker(self.cmds(), self.PORTS, self.TRACE)
        self.assertEqual(status, 0, out)
        self.assertIn("RESULT PASS hand", out)

    def test_wrong_time_delta(self):
        trace = list(self.TRACE)
        trace[3] += 1 << 35
        status, out = self.run_checker(self.cmds(), self.PORTS, trace)
        self.assertNotEqual(status, 0)
        self.assertIn("RESULT FAIL hand", out)

    def test_compact_first_record(self):
        trace = [0xAB030201 & ~0x300 | 0x100, 0x0000000700001000] + self.TRACE[3:]
        status, out = self.run_checker(self.cmds(), self.PORTS, trace)
        self.assertNotEqual(status, 0, out)

    def test_missing_record_without_loss(self):
        status, out = self.run_checker(self.cmds(), self.PORTS, self.TRACE[3:])
        self.assertNotEqual(status, 0, out)

    def test_empty_trace_with_traced_transactions(self):
        status, out = self.run_checker(self.cmds(), self.PORTS, [0] * 64)
        self.assertNotEqual(status, 0, out)
        self.assertIn("fewer", out)

    def test_wrong_counter(self):
        cmds = self.cmds()
        cmds[8] = "60 APBR 1104 00000003 2 0"
        status, out = self.run_checker(cmds, self.PORTS, self.TRACE)
        self.assertIn("1104", out)
        self.assertNotEqual(status, 0)

    def test_wrong_crc(self):
        cmds = self.cmds()
        cmds[-1] = "82 APBR 114c %08x 2 0" % (self.CRC ^ 1)
        status, out = self.run_checker(cmds, self.PORTS, self.TRACE)
        self.assertNotEqual(status, 0, out)

    def test_block_while_running(self):
        status, out = self.run_checker(self.cmds(), self.PORTS + ["50 3 BLOCK AW"], self.TRACE)
        self.assertNotEqual(status, 0, out)
        self.assertIn("BLOCK", out)

    def test_stop_trigger_allows_block(self):
        cmds = self.cmds()[:8] + ["11 APBW 105c 00000001 f 2 0", "11 APBW 1060 00000001 f 2 0"] + self.cmds()[8:10]
        cmds.sort(key=lambda line: int(line.split()[0]))
        ports = self.PORTS + ["36 3 BLOCK AR"]
        status, out = self.run_checker(cmds, ports, self.TRACE)
        self.assertEqual(status, 0, out)
        early = self.PORTS + ["35 3 BLOCK AR"]
        status, out = self.run_checker(cmds, early, self.TRACE)
        self.assertNotEqual(status, 0, out)

    def test_stop_source_and_time(self):
        cmds = self.cmds()[:8] + ["11 APBW 105c 00000001 f 2 0", "11 APBW 1060 00000001 f 2 0",
                                  "70 APBR 0118 00000001 2 0", "75 APBR 011c 0000001e 2 0"]
        cmds.sort(key=lambda line: int(line.split()[0]))
        status, out = self.run_checker(cmds, self.PORTS, self.TRACE)
        self.assertEqual(status, 0, out)
        self.assertIn("RESULT PASS", out)
        wrong = [line.replace("0118 00000001", "0118 00200000") for line in cmds]
        status, out = self.run_checker(wrong, self.PORTS, self.TRACE)
        self.assertNotEqual(status, 0, out)
        late = [line.replace("011c 0000001e", "011c 0000001f") for line in cmds]
        status, out = self.run_checker(late, self.PORTS, self.TRACE)
        self.assertNotEqual(status, 0, out)

    def test_halt_request_on_stop(self):
        cmds = self.cmds()[:8] + ["11 APBW 105c 00000001 f 2 0", "11 APBW 1060 00000001 f 2 0",
                                  "13 APBW 0110 00000001 f 2 0"] + self.cmds()[8:10]
        cmds.sort(key=lambda line: int(line.split()[0]))
        ports = ["1 top HALTREQ 0"] + self.PORTS + ["36 top HALTREQ 1"]
        ports.sort(key=lambda line: int(line.split()[0]))
        status, out = self.run_checker(cmds, ports, self.TRACE)
        self.assertEqual(status, 0, out)
        late = [line.replace("36 top", "40 top") for line in ports]
        late.sort(key=lambda line: int(line.split()[0]))
        status, out = self.run_checker(cmds, late, self.TRACE)
        self.assertNotEqual(status, 0, out)
        self.assertIn("halt_req", out)

    def test_dbg_reset_clears_counters_and_filters(self):
        # the AW match of cycle 40 is still in the pipeline when the reset asserts in 42
        cmds = self.cmds()[:8] + ["42 RST DBG 0", "50 RST DBG 1", "80 APBR 1104 00000000 2 0",
                                  "86 APBR 1040 00000000 2 0", "92 APBR 0008 00000000 2 0", "200 END"]
        status, out = self.run_checker(cmds, self.PORTS, [], verbose=True)
        self.assertEqual(status, 0, out)
        self.assertIn("checked register reads: 3", out)
        for wrong in ("80 APBR 1104 00000001 2 0", "86 APBR 1040 00000001 2 0", "92 APBR 0008 00000001 2 0"):
            bad = [wrong if line.split()[:3] == wrong.split()[:3] else line for line in cmds]
            status, out = self.run_checker(bad, self.PORTS, [])
            self.assertNotEqual(status, 0, "%s accepted: %s" % (wrong, out))

    def test_counts_before_dbg_reset_kept(self):
        cmds = self.cmds()[:8] + ["60 APBR 1104 00000002 2 0", "70 RST DBG 0", "80 RST DBG 1",
                                  "100 APBR 1104 00000000 2 0", "200 END"]
        status, out = self.run_checker(cmds, self.PORTS, [], verbose=True)
        self.assertEqual(status, 0, out)
        self.assertIn("checked register reads: 2", out)

    def test_open_across_dbg_reset_untracked(self):
        # Fall logged in 32 and release in 36, so cycle L+1 is log 38. The reads of 30 and 38 are
        # old and complete after debug is on again, so only the read of 39 (time 0) counts, with
        # latency 25 at time 25. A fall on an edge leaves the boundary where it is.
        cmds = self.cmds()[:8] + ["32 RST DBG 0{edge}", "36 RST DBG 1", "44 APBW 0008 00000001 f 2 0",
                                  "80 APBW 1100 00000001 f 2 0", "100 APBR 1134 {count:08x} 2 0",
                                  "102 APBR 1124 00000019 2 0", "104 APBR 112c 00000019 2 0",
                                  "106 APBR 114c 00000000 2 0", "200 END"]
        ports = ["30 0 AR 05 00001000 00 3 1 2", "38 0 AR 07 00003000 00 3 1 2",
                 "39 0 AR 06 00002000 00 3 1 2", "60 0 R 05 0000000000000001 0 1",
                 "62 0 R 07 0000000000000003 0 1", "64 0 R 06 0000000000000002 0 1"]
        for edge in ("", " edge"):
            status, out = self.run_checker([x.format(count=1, edge=edge) for x in cmds], ports, [], verbose=True)
            self.assertEqual(status, 0, out)
            self.assertIn("checked register reads: 4", out)
            status, out = self.run_checker([x.format(count=2, edge=edge) for x in cmds], ports, [])
            self.assertNotEqual(status, 0, out)


    def test_commit_after_the_last_completion(self):
        # The statistics filter is committed while the read is open, and the copy comes once the
        # port is idle, within the event unit's lag (port 1 keeps the replay going). The read still
        # counts under the old setting.
        cmds = self.cmds()[:8] + ["32 APBW 1008 00000061 f 2 0", "34 APBW 0010 00000001 f 2 0",
                                  "80 APBW 1100 00000001 f 2 0", "100 APBR 1134 {count:08x} 2 0", "200 END"]
        ports = ["30 0 AR 05 00001000 00 3 1 2", "40 0 R 05 0000000000000001 0 1",
                 "47 1 AR 01 00003000 00 3 1 2", "49 1 R 01 0000000000000003 0 1"]
        status, out = self.run_checker([x.format(count=1) for x in cmds], ports, [], verbose=True)
        self.assertEqual(status, 0, out)
        self.assertIn("checked snapshot reads: 1", out)
        status, out = self.run_checker([x.format(count=0) for x in cmds], ports, [])
        self.assertNotEqual(status, 0, out)


class DebugResetTiming(unittest.TestCase):
    """Time base, stop release and halt request around a debug reset that falls in cycle 60."""

    BASE = ["0 TEST hand 1", "1 DBGEN 1", "1 SPIDEN 0", "1 RST DBG 0", "3 RST DBG 1", "16 APBW 0008 00000001 f 2 0",
            "20 APBW 0110 0000000f f 2 0", "40 APBW 0100 00000001 f 2 0"]

    def run_logs(self, extra_cmds, ports):
        cmds = self.BASE + ["60 RST DBG 0"] + extra_cmds
        cmds.sort(key=lambda line: int(line.split()[0]))
        ports = sorted(ports, key=lambda line: int(line.split()[0]))
        return Checker.run_checker(self, cmds + ["300 END"], ports, [])

    def test_time_base(self):
        chk = c.Checker(".", "hand")
        chk.dbg_windows = [[1, 3, False], [60, 70, False]]
        # running through cycle 0 (log 61), 0 from cycle 1 to L+2 (log 73), 1 in L+3
        self.assertEqual([chk.time_of(k) for k in (60, 61, 62, 73, 74, 80)], [54, 55, 0, 0, 1, 7])
        halt = ["1 top HALTREQ 0", "40 top HALTREQ f", "63 top HALTREQ 0"]
        status, out = self.run_logs(["70 RST DBG 1", "77 APBR 0138 00000001 2 0"], halt)
        self.assertEqual(status, 0, out)
        status, out = self.run_logs(["70 RST DBG 1", "77 APBR 0138 00000002 2 0"], halt)
        self.assertNotEqual(status, 0, out)

    def test_latency_from_time_zero(self):
        env = c.Env()
        env.time_of = lambda k: max(0, k - 73)
        txn = m.Txn(0, False, 1, 0x100, 0, 3, 1, 2, issue=65, done=90, clock=env.time_of)
        self.assertEqual(txn.latency, 17)

    def test_stop_held_through_cycle_one(self):
        ports = ["1 top HALTREQ 0", "40 3 BLOCK AR", "40 top HALTREQ f", "62 5 BLOCK AW", "63 top HALTREQ 0"]
        status, out = self.run_logs(["70 RST DBG 1"], ports)
        self.assertEqual(status, 0, out)
        status, out = self.run_logs(["70 RST DBG 1"], ports + ["63 6 BLOCK AW"])
        self.assertNotEqual(status, 0, out)
        late = [line.replace("63 top HALTREQ 0", "64 top HALTREQ 0") for line in ports]
        status, out = self.run_logs(["70 RST DBG 1"], late)
        self.assertNotEqual(status, 0, out)
        status, out = self.run_logs(["70 RST DBG 1"], ports[:4] + ["64 top HALTREQ 0"])
        self.assertNotEqual(status, 0, out)

    def test_stop_caught_by_the_fall(self):
        base = [x for x in self.BASE if "0100" not in x]
        ports = ["1 top HALTREQ 0", "62 5 BLOCK AW"]
        for due, legal in ((61, True), (62, True), (63, False)):
            cmds = base + ["60 RST DBG 0", "%d APBCUT 0100 00000001" % due, "70 RST DBG 1",
                           "77 APBW 0100 00000001 f 2 0"]
            cmds.sort(key=lambda line: int(line.split()[0]))
            status, out = Checker.run_checker(self, cmds + ["300 END"], ports, [])
            self.assertEqual(status == 0, legal, "due %d: %s" % (due, out))


    def test_trigger_due_in_cycle_one(self):
        # the AR of cycle 30 fires a stop due in 36, cycle 1 of a reset falling in 34
        hand = Checker.CMDS[:8] + ["11 APBW 105c 00000001 f 2 0", "11 APBW 1060 00000001 f 2 0"]
        hand = [line for line in hand if "RST DBG" not in line] + ["1 RST DBG 0", "3 RST DBG 1"]
        ports = ["30 0 AR 05 00001000 03 3 1 2", "36 3 BLOCK AR"]
        for fall, legal in ((34, True), (33, False)):
            cmds = hand + ["%d RST DBG 0" % fall, "44 RST DBG 1", "200 END"]
            cmds.sort(key=lambda line: int(line.split()[0]))
            status, out = Checker.run_checker(self, cmds, ports, [])
            self.assertEqual(status == 0, legal, "fall %d: %s" % (fall, out))


NI = nd_ni.OFFSET


class Readout(unittest.TestCase):
    """Read-out of port 0, stopped by RC_CMD in cycle 40, with every value worked by hand.

    Time 0 is cycle 6. The AR of cycle 20 (ID 5, four beats) has one beat back, the AW of 24
    (ID 1, two beats) one beat taken, and the AR of 26 (ID 5, secure) none. The hand-made design
    puts the AW in entry 0 and the two reads in entries 37 and 36. Five handshake cycles are
    counted by cycle 28. An AR of ID 7 and the last W beat are offered and withheld.
    """

    CMDS = ["0 TEST hand 1", "1 DBGEN 1", "1 SPIDEN 0", "1 RST DBG 0", "3 RST DBG 1",
            "16 APBW 0008 00000001 f 2 0", "40 APBW 0100 00000001 f 2 0"]
    PORTS = ["20 0 AR 05 00001000 03 3 1 2", "22 0 R 05 0000000000000011 0 0", "24 0 AW 01 00002000 01 3 1 2",
             "25 0 W 0000000000001234 ff 0", "26 0 AR 05 00003000 00 3 1 0"]
    PINS = "0 0 00 00000000 00 0 0 0 1 0 000000000000abcd ff 1 1 0 07 00004000 00 3 1 2 0"
    ENTRY = {37: {"ENT_CTRL": 0x03053121, "ENT_ADDR": 0x1000, "ENT_ISSUE_LO": 14, "ENT_ISSUE_HI": 0,
                  "ENT_LINKS": 0xA401},
             36: {"ENT_CTRL": 0x00053101, "ENT_ADDR": 0, "ENT_ISSUE_LO": 20, "ENT_ISSUE_HI": 0, "ENT_LINKS": 0},
             0: {"ENT_CTRL": 0x01013123, "ENT_ADDR": 0x2000, "ENT_ISSUE_LO": 18, "ENT_ISSUE_HI": 0,
                 "ENT_LINKS": 0x1}}
    SUMMARY = {"CAP_CHANGE": 5, "SUM_OPEN": 0x102, "SUM_UNTR": 0, "SUM_HEADS": 0x8000A5, "AW_CTRL": 0,
               "AW_ADDR": 0, "AR_CTRL": 0x00073121, "AR_ADDR": 0x4000, "W_CTRL": 0xFF0D, "W_DATA_LO": 0xABCD,
               "W_DATA_HI": 0}

    class Walk:
        """Accesses of one port six cycles apart, logged as the bench logs them."""

        def __init__(self, start=50, port=0, pins=None):
            self.cycle = start
            self.port = port
            self.pins = pins
            self.lines = []

        def addr(self, name):
            return 0x1000 + 0x200 * self.port + NI[name]

        def write(self, name, data, err=0, pins=None):
            self.lines.append((self.cycle, "W", self.addr(name), data, err))
            if name == "INDEX" and not err:
                self.lines.append((self.cycle, "UP", "%x %d %s" % (self.port, self.cycle - 2, pins or self.pins), 0, 0))
            self.cycle += 6

        def read(self, name, data, err=0):
            self.lines.append((self.cycle, "R", self.addr(name), data, err))
            self.cycle += 6

        def capture(self, entry, list_id=0, reads=(), values=None, pins=None):
            self.write("INDEX", entry | list_id << 8, pins=pins)
            for name in reads:
                self.read(name, values[name])

    def entry_reads(self, walk, entry, values=None, list_id=0):
        values = dict(values or self.ENTRY.get(entry, {name: 0 for name in nd_ni.ENTRY_NAMES}))
        walk.capture(entry, list_id, nd_ni.ENTRY_NAMES, values, pins=Readout.PINS)

    def walk(self, start=50):
        w = self.Walk(start, pins=self.PINS)
        w.read("CHANGE", 5)
        w.capture(37, 5, ["CAP_CHANGE", "ENT_CTRL", "ENT_ADDR", "ENT_ISSUE_LO", "ENT_ISSUE_HI", "ENT_LINKS",
                          "SUM_OPEN", "SUM_UNTR", "SUM_HEADS", "AW_CTRL", "AW_ADDR", "AR_CTRL", "AR_ADDR", "W_CTRL",
                          "W_DATA_LO", "W_DATA_HI"], dict(self.SUMMARY, **self.ENTRY[37]))
        self.entry_reads(w, 36)
        self.entry_reads(w, 0)
        w.read("CHANGE", 5)
        return w

    def run_logs(self, walk_lines, cmds=None, ports=None, ni_extra=(), cmd_drop=None, verbose=False):
        cmds = list(cmds or self.CMDS)
        ni = []
        for cycle, kind, addr, data, *rest in walk_lines:
            if kind == "UP":
                ni.append("%d UP %s" % (cycle, addr))
                continue
            err = rest[0]
            if kind == "W":
                ni.append("%d W %04x %08x f %d" % (cycle, addr, data, err))
                cmds.append("%d APBW %04x %08x f 2 %d" % (cycle, addr, data, err))
            else:
                ni.append("%d R %04x %08x %d" % (cycle, addr, data, err))
                cmds.append("%d APBR %04x %08x 2 %d" % (cycle, addr, data, err))
        if cmd_drop is not None:
            cmds = [line for line in cmds if cmd_drop not in line]
        cmds.sort(key=lambda line: int(line.split()[0]))
        with tempfile.TemporaryDirectory() as logdir:
            for name, lines in (("cmds.log", cmds + ["2000 END"]), ("ports.log", ports or self.PORTS),
                                (nd_ni.LOG_NAME, ni + list(ni_extra))):
                with open(os.path.join(logdir, name), "w") as handle:
                    handle.write("\n".join(lines) + "\n")
            sys.argv = ["nd_check.py", "--logdir", logdir, "--test", "hand", "--no-valid-log"] + ["--verbose"] * verbose
            out = io.StringIO()
            with redirect_stdout(out):
                status = c.main()
        return status, out.getvalue()

    def assert_fails(self, lines, text=None, **kwargs):
        status, out = self.run_logs(lines, **kwargs)
        self.assertNotEqual(status, 0, out)
        if text:
            self.assertIn(text, out)

    def test_walk_passes(self):
        w = self.walk()
        status, out = self.run_logs(w.lines, verbose=True)
        self.assertEqual(status, 0, out)
        self.assertIn("checked read-out captures: 3", out)
        self.assertIn("checked read-out entries resolved: 3", out)

    def test_refused_while_running(self):
        w = self.Walk(30)
        w.read("CHANGE", 0, err=1)
        status, out = self.run_logs(w.lines + self.walk().lines, verbose=True)
        self.assertEqual(status, 0, out)
        self.assertIn("checked read-out accesses refused: 1", out)
        w = self.Walk(30)
        w.read("CHANGE", 3)
        self.assert_fails(w.lines, "refused with an error")
        w = self.Walk(30)
        w.read("CHANGE", 3, err=1)
        self.assert_fails(w.lines, "zero data")

    def test_refused_index_write_takes_no_capture(self):
        w = self.Walk(30)
        w.write("INDEX", 37, err=1)
        w.cycle = 50
        w.read("ENT_CTRL", 0)
        status, out = self.run_logs(w.lines)
        self.assertEqual(status, 0, out)
        w.lines[-1] = (50, "R", 0x1000 + NI["ENT_CTRL"], self.ENTRY[37]["ENT_CTRL"], 0)
        self.assert_fails(w.lines, "ENT_CTRL")

    def test_wrong_beats(self):
        values = dict(self.ENTRY[36], ENT_LINKS=0x1)
        w = self.walk()
        self.entry_reads(w, 36, values)
        self.assert_fails(w.lines, "entry 36")

    def test_secure_address_shown(self):
        w = self.walk()
        self.entry_reads(w, 36, dict(self.ENTRY[36], ENT_ADDR=0x3000))
        self.assert_fails(w.lines, "ENT_ADDR=00003000")
        cmds = self.CMDS + ["5 SPIDEN 1", "17 APBW 0008 00000003 f 0 0"]
        w = self.Walk(50, pins=self.PINS)
        self.entry_reads(w, 36, dict(self.ENTRY[36], ENT_ADDR=0x3000))
        status, out = self.run_logs(w.lines, cmds=cmds)
        self.assertEqual(status, 0, out)
        w = self.Walk(50, pins=self.PINS)
        self.entry_reads(w, 36)
        self.assert_fails(w.lines, "entry 36", cmds=cmds)

    def test_entry_moved(self):
        w = self.walk()
        self.entry_reads(w, 35, self.ENTRY[37])
        self.assert_fails(w.lines, "entry 37")

    def test_entry_cleared_while_open(self):
        w = self.walk()
        self.entry_reads(w, 37, {name: 0 for name in nd_ni.ENTRY_NAMES})
        self.assert_fails(w.lines, "still holding")

    def test_wrong_successor(self):
        w = self.walk()
        self.entry_reads(w, 37, dict(self.ENTRY[37], ENT_LINKS=0xA301))
        self.assert_fails(w.lines, "NEXT_ID 36")

    def test_wrong_head(self):
        w = self.walk()
        w.capture(38, 5, ["SUM_HEADS"], {"SUM_HEADS": 0x8000A4})
        self.assert_fails(w.lines, "SUM_HEADS")
        w = self.walk()
        w.capture(38, 1, ["SUM_HEADS"], {"SUM_HEADS": 0x808000})
        status, out = self.run_logs(w.lines)
        self.assertEqual(status, 0, out)

    def test_whole_table(self):
        w = self.walk()
        for entry in range(38):
            w.capture(entry, 0, ["ENT_CTRL"], {"ENT_CTRL": self.ENTRY.get(entry, {}).get("ENT_CTRL", 0)},
                      pins=self.PINS)
        status, out = self.run_logs(w.lines, verbose=True)
        self.assertEqual(status, 0, out)
        self.assertIn("checked read-out whole tables: 1", out)
        w = self.walk()
        for entry in range(38):
            ctrl = 0 if entry == 36 else self.ENTRY.get(entry, {}).get("ENT_CTRL", 0)
            w.capture(entry, 0, ["ENT_CTRL"], {"ENT_CTRL": ctrl}, pins=self.PINS)
        self.assert_fails(w.lines, "still holding")
        # a table that never showed the second read
        w = self.Walk(50, pins=self.PINS)
        for entry in range(38):
            ctrl = 0 if entry == 36 else self.ENTRY.get(entry, {}).get("ENT_CTRL", 0)
            w.capture(entry, 0, ["ENT_CTRL"], {"ENT_CTRL": ctrl}, pins=self.PINS)
        self.assert_fails(w.lines, "one per open tracked transaction")

    def test_withheld_requests(self):
        w = self.Walk(50, pins=self.PINS)
        w.capture(38, 0, ["AR_CTRL", "AR_ADDR", "W_CTRL", "W_DATA_LO"], self.SUMMARY)
        status, out = self.run_logs(w.lines)
        self.assertEqual(status, 0, out)
        for name, value in (("AR_CTRL", 0x00063121), ("W_DATA_LO", 0), ("W_CTRL", 0xFF05), ("AW_CTRL", 1)):
            w = self.Walk(50, pins=self.PINS)
            w.capture(38, 0, [name], dict(self.SUMMARY, **{name: value}))
            self.assert_fails(w.lines, "NI_%s" % name)
        # an AR raised downstream and not taken in the cycle before reads as waiting
        waiting = self.PINS[:-1] + "4"
        for value, ok in ((0x00073123, True), (0x00073129, False), (0x00073121, False)):
            w = self.Walk(50, pins=waiting)
            w.capture(38, 0, ["AR_CTRL"], {"AR_CTRL": value})
            status, out = self.run_logs(w.lines)
            self.assertEqual(status == 0, ok, "%08x: %s" % (value, out))
        # a W handshake in the cycle before the capture leaves the owner unknown
        w = self.Walk(50, pins=self.PINS)
        w.capture(38, 0, ["W_CTRL", "W_DATA_LO"], {"W_CTRL": 0x5, "W_DATA_LO": 0})
        ports = self.PORTS + ["47 0 W 0000000000005678 ff 1"]
        status, out = self.run_logs(w.lines, ports=ports)
        self.assertEqual(status, 0, out)
        # the port's own handshake in the capture cycle shows no withheld VALID
        taken = self.PINS.replace("1 0 07 00004000", "1 1 07 00004000")
        w = self.Walk(50, pins=taken)
        w.capture(38, 0, ["AR_CTRL", "AR_ADDR"], {"AR_CTRL": 0, "AR_ADDR": 0})
        status, out = self.run_logs(w.lines, ports=self.PORTS + ["48 0 AR 07 00004000 00 3 1 2"])
        self.assertEqual(status, 0, out)

    def test_change_count(self):
        w = self.Walk(50)
        w.read("CHANGE", 6)
        self.assert_fails(w.lines, "NI_CHANGE")
        # a handshake in cycle 47 is counted from cycle 49, the value a read with PREADY in 51 returns
        ports = self.PORTS + ["47 0 R 05 0000000000000012 0 0"]
        for k, value, ok in ((50, 5, True), (51, 6, True), (50, 6, False)):
            w = self.Walk(k)
            w.read("CHANGE", value)
            status, out = self.run_logs(w.lines, ports=ports)
            self.assertEqual(status == 0, ok, "PREADY %d value %d: %s" % (k, value, out))

    def test_functional_reset_empties_the_table(self):
        cmds = self.CMDS + ["60 RST FN 0", "66 RST FN 1"]
        w = self.Walk(80, pins=self.PINS)
        w.read("CHANGE", 6)
        w.capture(37, 5, ["CAP_CHANGE", "ENT_CTRL", "SUM_OPEN", "SUM_HEADS"],
                  {"CAP_CHANGE": 6, "ENT_CTRL": 0, "SUM_OPEN": 0, "SUM_HEADS": 0})
        status, out = self.run_logs(w.lines, cmds=cmds)
        self.assertEqual(status, 0, out)
        w = self.Walk(80, pins=self.PINS)
        w.capture(37, 5, ["ENT_CTRL"], self.ENTRY[37])
        self.assert_fails(w.lines, "entry 37", cmds=cmds)

    def test_debug_reset_clears_and_ages(self):
        # the fall in 60 releases the stop and clears the index, the count and the capture
        cmds = self.CMDS + ["60 RST DBG 0", "64 RST DBG 1", "80 APBW 0008 00000001 f 2 0",
                            "86 APBW 0100 00000001 f 2 0"]
        w = self.Walk(44, pins=self.PINS)
        w.capture(37, 5, ["ENT_CTRL"], self.ENTRY[37])
        w.cycle = 100
        w.read("INDEX", 0)
        w.read("ENT_CTRL", 0)
        w.read("CHANGE", 0)
        w.capture(37, 5, ["ENT_CTRL", "ENT_ISSUE_LO", "ENT_LINKS"],
                  {"ENT_CTRL": 0x03053125, "ENT_ISSUE_LO": 14, "ENT_LINKS": 0xA401})
        status, out = self.run_logs(w.lines, cmds=cmds)
        self.assertEqual(status, 0, out)
        stale = list(w.lines)
        stale[4] = (stale[4][0], "R", stale[4][2], self.ENTRY[37]["ENT_CTRL"], 0)
        self.assert_fails(stale, "ENT_CTRL", cmds=cmds)
        young = list(w.lines)
        young[-3] = (young[-3][0], "R", young[-3][2], 0x03053121, 0)
        self.assert_fails(young, "entry 37", cmds=cmds)

    def test_tap_window(self):
        # through the TAP the request falls somewhere after the line before the previous one
        cmds = self.CMDS + ["30 TAPR 1018 00000000 1", "60 MARK walk", "70 TAPR 1018 00000005 0", "80 TAPR 1010 00000000 0"]
        status, out = self.run_logs([], cmds=cmds)
        self.assertEqual(status, 0, out)
        for wrong in ("30 TAPR 1018 00000000 0", "70 TAPR 1018 00000004 0", "70 TAPR 1018 00000005 2"):
            bad = [wrong if line.split()[:3] == wrong.split()[:3] else line for line in cmds]
            if "00000005 2" in wrong:
                # a busy scan collected nothing, so there is nothing to compare
                status, out = self.run_logs([], cmds=bad)
                self.assertEqual(status, 0, out)
                continue
            self.assert_fails([], "TAP read NI_CHANGE", cmds=bad)

    def test_logs_disagree(self):
        self.assert_fails(self.walk().lines, "logged alike", cmd_drop="APBR 1018")

    def test_unparsable_line(self):
        self.assert_fails(self.walk().lines, "can parse", ni_extra=["52 R 1018 zz 0"])

    def test_no_pins_for_a_capture(self):
        w = self.walk()
        lines = [line for line in w.lines if line[1] != "UP"]
        self.assert_fails(lines, "pins")


def spec_records(port, txns, drops, time_zero, trace_data=True):
    """Records of one port written straight from the record rules, with given drops.

    txns are (done, issue, write, ident, addr, length, size, burst, resp, data),
    drops the indices whose record does not fit. Returns (record words, loss
    records) as lists of word lists in stream order.
    """
    out = []
    time_base = 0
    addr_base = 0
    since_full = None
    lost = 0
    lost_since_full = False
    for index, (done, issue, write, ident, addr, length, size, burst, resp, data) in enumerate(txns):
        now = done - time_zero
        full = since_full is None or since_full == 255 or lost_since_full or now - time_base >= 1 << 29
        if index in drops or (lost_since_full and not full):
            lost += 1
            lost_since_full = True
            continue
        head = (2 if full else 1) | (port << 4) | ((3 if full else 2) + int(trace_data) - 1) << 8
        head |= int(write) << 11 | int(trace_data) << 12 | resp << 14 | length << 16 | size << 24
        head |= burst << 27 | ident << 29
        latency = done - issue
        if full:
            words = [head | lost << 35, now, addr | latency << 32]
            since_full = 0
            lost = 0
            lost_since_full = False
        else:
            words = [head | (now - time_base) << 35, ((addr - addr_base) & 0xFFFFFFFF) | latency << 32]
            since_full += 1
        if trace_data:
            words.append(data)
        out.append(words)
        time_base = now
        addr_base = addr
    if lost:
        out.append([3 | port << 4 | 1 << 8 | lost << 35, txns[-1][0] - time_zero + 50])
    return out


class RandomTraffic(unittest.TestCase):
    """Random serial traffic on four ports, records from spec_records, checked end to end."""

    def build(self, seed):
        import random
        rng = random.Random(seed)
        cmds = ["0 TEST random %d" % seed, "1 DBGEN 1", "1 SPIDEN 1", "3 RST DBG 1"]
        cycle = 10
        for port in range(4):
            base = 0x1000 + 0x200 * port
            cmds.append("%d APBW %04x 00000001 f 2 0" % (cycle, base + 0x40))
            cmds.append("%d APBW %04x 00000011 f 2 0" % (cycle + 2, base + 0x08))
            cycle += 4
        cmds.append("%d APBW 0010 0000000f f 2 0" % cycle)
        cmds.append("%d APBW 0008 00000001 f 2 0" % (cycle + 2))
        ports = []
        per_port = {}
        for port in range(4):
            now = 40
            w_free = 0
            txns = []
            for _ in range(rng.randint(20, 320)):
                now += rng.randint(1, 6)
                write = rng.random() < 0.5
                ident = rng.randrange(64)
                addr = rng.randrange(0, 1 << 20) * 8
                length = rng.choice([0, 1, 3, 7])
                size = 3
                burst = rng.choice([0, 1])
                data = [rng.getrandbits(64) for _ in range(length + 1)]
                resp = rng.randrange(4)
                issue = now
                if write:
                    early = rng.random() < 0.3
                    beat_at = max(now - length - 1 if early else now, w_free)
                    w_free = beat_at + length + 1
                    for beat in range(length + 1):
                        ports.append((beat_at + beat, port, "W %016x ff %d" % (data[beat], beat == length)))
                    ports.append((now, port, "AW %02x %08x %02x %d %d 2" % (ident, addr, length, size, burst)))
                    now = max(now, beat_at + length) + rng.randint(1, 4)
                    ports.append((now, port, "B %02x %d" % (ident, resp)))
                else:
                    ports.append((now, port, "AR %02x %08x %02x %d %d 2" % (ident, addr, length, size, burst)))
                    now += rng.randint(1, 3)
                    for beat in range(length + 1):
                        last = beat == length
                        ports.append((now, port, "R %02x %016x %d %d" % (ident, data[beat], resp if last else 0, last)))
                        now += 1
                    now -= 1
                txns.append((now, issue, write, ident, addr, length, size, burst, resp, data[0]))
                if rng.random() < 0.02:
                    now += rng.randint(1 << 29, 1 << 30)
            per_port[port] = txns
            end = now
        order = {"AW": 0, "W": 1, "B": 2, "AR": 3, "R": 4}
        ports.sort(key=lambda x: (x[0], x[1], order[x[2].split()[0]]))
        port_lines = ["%d %x %s" % p for p in ports]
        streams = []
        for port in range(4):
            txns = per_port[port]
            drops = set(i for i in range(len(txns)) if rng.random() < 0.05)
            streams.append(spec_records(port, txns, drops, 6))
        words = []
        queues = [list(s) for s in streams]
        while any(queues):
            port = rng.choice([p for p in range(4) if queues[p]])
            record = queues[port].pop(0)
            room = 64 - len(words) % 64
            if len(record) > room:
                words += [0] * room
            words += record
        cmds.append("%d END" % (max(p[0] for p in ports) + 100))
        return cmds, port_lines, words

    def run_case(self, seed, corrupt=None):
        cmds, ports, words = self.build(seed)
        if corrupt is not None:
            index, bit = corrupt
            words = list(words)
            words[index] ^= 1 << bit
        return Checker.run_checker(self, cmds, ports, words)

    def test_random_pass_and_corruptions(self):
        import random
        for seed in range(1, 5):
            status, out = self.run_case(seed)
            self.assertEqual(status, 0, "seed %d: %s" % (seed, out))
            _, _, words = self.build(seed)
            rng = random.Random(100 + seed)
            for _ in range(8):
                index = rng.randrange(len(words))
                if words[index] == 0 and index % 64 == 63:
                    continue
                bit = rng.randrange(64)
                status, out = self.run_case(seed, (index, bit))
                self.assertNotEqual(status, 0, "seed %d word %d bit %d undetected" % (seed, index, bit))


class ShellStatusCheck(unittest.TestCase):
    """A beat stop of port 8 alone with one step, status reads worked by hand."""

    CMDS = [
        "0 TEST hand 1",
        "1 DBGEN 1",
        "1 SPIDEN 0",
        "3 RST DBG 1",
        "16 APBW 0008 00000001 f 2 0",
        "60 APBR 0140 0000feff 2 0",
        "100 APBW 0104 00000100 f 2 0",
        "110 APBW 0100 00000001 f 2 0",
        "130 APBR 0124 00000100 2 0",
        "132 APBR 0128 00000100 2 0",
        "140 APBW 0108 00000100 f 2 0",
        "150 APBW 0100 00000004 f 2 0",
        "180 APBR 012c 00000000 2 0",
        "182 APBR 0140 0000feff 2 0",
        "184 APBR 2004 00000203 2 0",
        "220 APBW 0100 00000002 f 2 0",
        "230 APBR 0124 00000000 2 0",
        "300 END",
    ]
    PORTS = [
        "30 8 AR 01 00001000 00 3 1 2",
        "40 8 AR 02 00001040 00 3 1 2",
        "80 8 R 01 0000000000000001 0 1",
        "90 8 R 02 0000000000000002 0 1",
        "105 8 AR 03 00001080 00 3 1 2",
        "145 8 R 03 0000000000000003 0 1",
        "160 8 AR 04 000010c0 00 3 1 2",
        "200 8 R 04 0000000000000004 0 1",
    ]

    def run_status(self, cmds, ports, waits=()):
        with tempfile.TemporaryDirectory() as logdir:
            for name, lines in (("cmds.log", cmds), ("ports.log", ports), ("shell.log", waits)):
                with open(os.path.join(logdir, name), "w") as handle:
                    handle.write("".join(line + "\n" for line in lines))
            open(os.path.join(logdir, "trace.log"), "w").close()
            sys.argv = ["nd_check.py", "--logdir", logdir, "--test", "hand", "--verbose", "--no-valid-log"]
            out = io.StringIO()
            with redirect_stdout(out):
                status = c.main()
        return status, out.getvalue()

    def test_pass(self):
        status, out = self.run_status(self.CMDS, self.PORTS)
        self.assertEqual(status, 0, out)
        self.assertIn("checked shell status reads: 7", out)
        self.assertIn("checked beat steps: 1", out)

    def test_second_ar_in_one_step(self):
        ports = sorted(self.PORTS + ["170 8 AR 05 00001100 00 3 1 2", "210 8 R 05 0000000000000005 0 1"],
                       key=lambda line: int(line.split()[0]))
        status, out = self.run_status(self.CMDS, ports)
        self.assertNotEqual(status, 0, out)
        self.assertIn("AR withheld", out)

    def test_waiting_ar_passes(self):
        # an AR raised downstream before the stop may still pass after it
        ports = sorted(self.PORTS + ["112 8 AR 05 00001100 00 3 1 2", "125 8 R 05 0000000000000005 0 1"],
                       key=lambda line: int(line.split()[0]))
        status, out = self.run_status(self.CMDS, ports, ["108 8 WAIT 4", "112 8 WAIT 0"])
        self.assertEqual(status, 0, out)

    def test_quiescent_wrong(self):
        cmds = list(self.CMDS)
        cmds[5] = "60 APBR 0140 0000ffff 2 0"
        status, out = self.run_status(cmds, self.PORTS)
        self.assertNotEqual(status, 0, out)
        self.assertIn("0140 = feff", out)
class SecureFlushCounts(unittest.TestCase):
    """Cumulative loss counts of one port around a secure withdrawal in cycle 100."""

    def checker(self):
        counts = {}
        chk = types.SimpleNamespace(sec_changes=[(40, True), (100, False)],
                                    count=lambda what, n=1: counts.__setitem__(what, counts.get(what, 0) + n))
        return c.TraceChecker(chk), counts

    def test_short_next_to_the_flush_is_made_up_later(self):
        trace, counts = self.checker()
        record = r.Record(kind=r.TYPE_FULL, port=3, time=103, tail=2, length=1, latency=5)
        owed = trace._settle_losses(3, record, 103, 5, 8, 10)
        self.assertEqual((owed, trace.failures), (3, []))
        self.assertEqual(counts["loss counts short after a secure flush"], 1)
        owed = trace._settle_losses(3, record, 160, 13, 10, 10, owed)
        self.assertEqual((owed, trace.failures), (0, []))

    def test_short_elsewhere_or_over_fails(self):
        trace, _ = self.checker()
        record = r.Record(kind=r.TYPE_FULL, port=3, time=160, tail=2, length=1, latency=5)
        trace._settle_losses(3, record, 160, 5, 8, 10)
        self.assertEqual(len(trace.failures), 1)
        self.assertIn("cumulative losses in [8, 10]", trace.failures[0][1])
        trace._settle_losses(3, record, 170, 14, 10, 10, 3)
        self.assertEqual(len(trace.failures), 2)
        self.assertIn("in [10, 13]", trace.failures[1][1])


class StepPick(unittest.TestCase):
    """Port 0 stopped alone at beat granularity, a first W beat raised long before its AW and a read behind it."""

    CMDS = [
        "0 TEST hand 1",
        "1 DBGEN 1",
        "1 SPIDEN 0",
        "3 RST DBG 1",
        "16 APBW 0008 00000001 f 2 0",
        "100 APBW 0104 00000001 f 2 0",
        "104 APBW 0108 00000001 f 2 0",
        "110 APBW 0100 00000001 f 2 0",
        "150 APBW 0100 00000004 f 2 0",
        "250 APBW 0100 00000004 f 2 0",
        "350 APBW 0100 00000002 f 2 0",
        "500 END",
    ]
    # W of AW 01 withheld from 120, AR 02 from 122, AW 01 and AR 03 from 200
    HELD = ["120 0 HELD 2", "122 0 HELD 6"]
    READ_FIRST = ["151 0 AR 02 00004000 00 3 1 2", "160 0 R 02 0000000000000001 0 1"]
    WRITE_NEXT = ["251 0 AW 01 00001000 01 3 1 2", "251 0 W 0000000000000002 ff 0"]
    REST = ["352 0 W 0000000000000003 ff 1", "352 0 AR 03 00006000 00 3 1 2", "360 0 B 01 0",
            "362 0 R 03 0000000000000004 0 1"]

    def run_pick(self, ports, held):
        return ShellStatusCheck.run_status(self, self.CMDS, by_cycle(ports), by_cycle(held))

    def test_read_passes_while_the_w_has_no_aw(self):
        held = self.HELD + ["151 0 HELD 2", "200 0 HELD 7", "251 0 HELD 6", "352 0 HELD 0"]
        status, out = self.run_pick(self.READ_FIRST + self.WRITE_NEXT + self.REST, held)
        self.assertEqual(status, 0, out)
        self.assertIn("checked step picks: 2", out)

    def test_first_w_ahead_of_the_picked_aw_passes(self):
        # the picked AW waits downstream from 251, and the target takes its first W beat first
        ports = self.READ_FIRST + ["251 0 W 0000000000000002 ff 0", "252 0 AW 01 00001000 01 3 1 2"] + self.REST
        held = self.HELD + ["151 0 HELD 2", "200 0 HELD 7", "250 0 WAIT 1", "251 0 HELD 6", "252 0 WAIT 0",
                            "352 0 HELD 0"]
        status, out = self.run_pick(ports, held)
        self.assertEqual(status, 0, out)
        self.assertIn("checked step picks: 2", out)

    def test_w_ahead_of_its_aw_fails(self):
        ports = ["151 0 W 0000000000000002 ff 0", "251 0 AW 01 00001000 01 3 1 2",
                 "352 0 W 0000000000000003 ff 1", "352 0 AR 02 00004000 00 3 1 2", "360 0 B 01 0",
                 "362 0 R 02 0000000000000001 0 1"]
        held = self.HELD + ["151 0 HELD 4", "200 0 HELD 5", "251 0 HELD 4", "352 0 HELD 0"]
        status, out = self.run_pick(ports, held)
        self.assertNotEqual(status, 0, out)
        self.assertIn("port 0 step picks AR in cycle 150 (write side first)", out)

    def test_read_side_after_a_read_fails(self):
        ports = self.READ_FIRST + ["251 0 AR 03 00006000 00 3 1 2", "352 0 AW 01 00001000 01 3 1 2",
                                   "352 0 W 0000000000000002 ff 0", "353 0 W 0000000000000003 ff 1",
                                   "360 0 B 01 0", "362 0 R 03 0000000000000004 0 1"]
        held = self.HELD + ["151 0 HELD 2", "200 0 HELD 7", "251 0 HELD 3", "352 0 HELD 0"]
        status, out = self.run_pick(ports, held)
        self.assertNotEqual(status, 0, out)
        self.assertIn("port 0 step picks AW in cycle 250 (write side first)", out)


def run_logs(cmds, ports, test="hand"):
    """nd_check on hand-written logs without a trace, verbose."""
    with tempfile.TemporaryDirectory() as logdir:
        for name, lines in (("cmds.log", cmds), ("ports.log", ports), ("trace.log", [])):
            with open(os.path.join(logdir, name), "w") as handle:
                handle.write("".join(line + "\n" for line in lines))
        sys.argv = ["nd_check.py", "--logdir", logdir, "--test", test, "--verbose", "--no-valid-log"]
        out = io.StringIO()
        with redirect_stdout(out):
            status = c.main()
    return status, out.getvalue()


def by_cycle(lines):
    return sorted(lines, key=lambda line: int(line.split()[0]))


class PortEnable(unittest.TestCase):
    """Port 0 left out of a first stop and taken into a second, RC_PORT_EN ending at ffff."""

    CMDS = [
        "0 TEST hand 1",
        "1 DBGEN 1",
        "1 SPIDEN 0",
        "3 RST DBG 1",
        "16 APBW 0008 00000001 f 2 0",
        "20 APBW 0104 0000fffe f 2 0",
        "30 APBW 0100 00000001 f 2 0",
        "60 APBW 0100 00000002 f 2 0",
        "70 APBW 0104 0000ffff f 2 0",
        "80 APBW 0100 00000001 f 2 0",
        "120 APBW 0100 00000002 f 2 0",
        "300 END",
    ]
    RUNNING = ["35 0 AR 01 00001000 00 3 1 2", "40 0 AR 02 00001040 00 3 1 2", "45 0 AR 03 00001080 00 3 1 2",
               "36 1 BLOCK AR"]

    def test_port_left_out_of_a_stop_runs(self):
        status, out = run_logs(self.CMDS, by_cycle(self.RUNNING))
        self.assertEqual(status, 0, out)

    def test_port_taken_into_the_next_stop(self):
        ports = self.RUNNING + ["85 0 AR 04 000010c0 00 3 1 2", "90 0 AR 05 00001100 00 3 1 2"]
        status, out = run_logs(self.CMDS, by_cycle(ports))
        self.assertNotEqual(status, 0, out)
        self.assertIn("port 0 at most one AR, and one AW not coupled to a waiting W beat, after stop at 80", out)
        status, out = run_logs(self.CMDS, by_cycle(self.RUNNING + ["37 0 BLOCK AR"]))
        self.assertNotEqual(status, 0, out)

    def test_enable_cleared_while_stopped_releases(self):
        cmds = by_cycle(self.CMDS + ["100 APBW 0104 0000fffe f 2 0", "130 APBW 0104 0000ffff f 2 0"])
        ports = self.RUNNING + ["85 0 BLOCK AR", "105 0 AR 04 000010c0 00 3 1 2", "110 0 AR 05 00001100 00 3 1 2",
                                "112 1 BLOCK AR"]
        status, out = run_logs(cmds, by_cycle(ports))
        self.assertEqual(status, 0, out)
        status, out = run_logs(cmds, by_cycle(ports + ["106 0 BLOCK AW"]))
        self.assertNotEqual(status, 0, out)
        self.assertIn("port 0 no BLOCK outside a stop", out)


class StopHandshakes(unittest.TestCase):
    """Port 0 stopped at beat granularity from 80 to 120 with two W bursts ahead of their AWs."""

    CMDS = [
        "0 TEST hand 1",
        "1 DBGEN 1",
        "1 SPIDEN 0",
        "3 RST DBG 1",
        "16 APBW 0008 00000001 f 2 0",
        "80 APBW 0100 00000001 f 2 0",
        "120 APBW 0100 00000002 f 2 0",
        "300 END",
    ]
    # the burst of AW 02 is complete and the last beat of AW 03 waits downstream at the stop
    AHEAD = [
        "40 0 AW 01 00001000 00 3 1 2", "41 0 W 0000000000000001 ff 1", "45 0 B 01 0",
        "60 0 W 0000000000000002 ff 0", "61 0 W 0000000000000003 ff 1",
        "70 0 W 0000000000000004 ff 0",
        "80 0 AW 02 00002000 01 3 1 2",
        "81 0 AW 03 00003000 01 3 1 2",
        "83 0 W 0000000000000005 ff 1",
        "90 0 B 02 0", "95 0 B 03 0",
    ]
    NEXT_WRITE = ["100 0 AW 04 00004000 00 3 1 2", "125 0 W 0000000000000006 ff 1", "130 0 B 04 0"]
    MESSAGE = "port 0 at most one AR, and one AW not coupled to a waiting W beat, after stop at 80"

    def test_aw_of_waiting_beat_passes(self):
        status, out = run_logs(self.CMDS, by_cycle(self.AHEAD + ["84 0 BLOCK W"]))
        self.assertEqual(status, 0, out)
        self.assertIn("checked AWs let through by a W beat waiting at a stop: 1", out)

    def test_second_uncoupled_aw_fails(self):
        status, out = run_logs(self.CMDS, by_cycle(self.AHEAD + self.NEXT_WRITE))
        self.assertNotEqual(status, 0, out)
        self.assertIn(self.MESSAGE, out)
        self.assertIn("AW 3 (1 coupled) AR 0", out)

    def test_withheld_beat_was_not_waiting(self):
        # W was withheld before the last beat passed, so that beat lets no AW through
        status, out = run_logs(self.CMDS, by_cycle(self.AHEAD + ["82 0 BLOCK W"]))
        self.assertNotEqual(status, 0, out)
        self.assertIn("AW 2 (0 coupled) AR 0", out)

    def test_second_ar_fails(self):
        reads = ["85 0 AR 05 00005000 00 3 1 2", "88 0 R 05 0000000000000007 0 1",
                 "95 0 AR 06 00006000 00 3 1 2", "98 0 R 06 0000000000000008 0 1"]
        status, out = run_logs(self.CMDS, by_cycle(self.AHEAD + reads[:2]))
        self.assertEqual(status, 0, out)
        status, out = run_logs(self.CMDS, by_cycle(self.AHEAD + reads))
        self.assertNotEqual(status, 0, out)
        self.assertIn(self.MESSAGE, out)
        self.assertIn("AW 2 (1 coupled) AR 2", out)


def run_raise_logs(cmds, ports, raises=None):
    """nd_check on hand-written logs with valid.log (none when raises is None), verbose."""
    with tempfile.TemporaryDirectory() as logdir:
        files = [("cmds.log", cmds), ("ports.log", ports), ("trace.log", [])]
        if raises is not None:
            files.append(("valid.log", raises))
        for name, lines in files:
            with open(os.path.join(logdir, name), "w") as handle:
                handle.write("".join(line + "\n" for line in lines))
        sys.argv = ["nd_check.py", "--logdir", logdir, "--test", "hand", "--verbose"]
        out = io.StringIO()
        with redirect_stdout(out):
            status = c.main()
    return status, out.getvalue()


class StopRaise(unittest.TestCase):
    """Port 0 stopped from 80 to 120, with the downstream VALID rises of valid.log."""

    CMDS = StopHandshakes.CMDS
    BURST = by_cycle(StopHandshakes.CMDS + ["20 APBW 1000 00000001 f 2 0"])

    # two W bursts ahead of their AWs, and the last beat of AW 03 waits downstream from 71 to 83
    AHEAD = [
        "40 0 AW 01 00001000 00 3 1 2", "41 0 W 0000000000000001 ff 1", "45 0 B 01 0",
        "60 0 W 0000000000000002 ff 0", "61 0 W 0000000000000003 ff 1",
        "70 0 W 0000000000000004 ff 0",
        "80 0 AW 02 00002000 01 3 1 2",
        "81 0 AW 03 00003000 01 3 1 2",
        "83 0 W 0000000000000005 ff 1",
        "90 0 B 02 0", "95 0 B 03 0",
        "121 0 AW 04 00004000 00 3 1 2", "124 0 W 0000000000000006 ff 1", "130 0 B 04 0",
    ]
    AHEAD_RAISES = ["40 0 RAISE AW", "41 0 RAISE W", "60 0 RAISE W", "61 0 RAISE W", "70 0 RAISE W",
                    "71 0 RAISE W", "80 0 RAISE AW", "81 0 RAISE AW", "121 0 RAISE AW", "122 0 RAISE W"]

    # an AR raised before the stop passes after it, one raised at 90 must not
    WAITING_AR = ["85 0 AR 05 00005000 00 3 1 2", "88 0 R 05 0000000000000007 0 1"]
    LATE_AR = ["92 0 AR 06 00006000 00 3 1 2", "95 0 R 06 0000000000000008 0 1"]

    # four beats of a write whose AW passed before the stop, two of them after it
    OWED = ["74 0 AW 09 00009000 03 3 1 2", "76 0 W 0000000000000011 ff 0", "77 0 W 0000000000000012 ff 0",
            "85 0 W 0000000000000013 ff 0", "86 0 W 0000000000000014 ff 1", "100 0 B 09 0"]
    OWED_RAISES = ["74 0 RAISE AW", "76 0 RAISE W", "77 0 RAISE W", "85 0 RAISE W", "86 0 RAISE W"]
    NEW_WRITE = ["91 0 AW 0a 0000a000 00 3 1 2", "92 0 W 0000000000000015 ff 1", "97 0 B 0a 0"]

    def test_waiting_valids_pass(self):
        ports = by_cycle(self.AHEAD + self.WAITING_AR)
        status, out = run_raise_logs(self.CMDS, ports, by_cycle(self.AHEAD_RAISES + ["78 0 RAISE AR"]))
        self.assertEqual(status, 0, out)
        # the two AWs raised for the beat waiting at the stop
        self.assertIn("checked VALID rises while stopped: 2", out)
        self.assertIn("checked request handshakes paired with their VALID rise: 11", out)

    def test_ar_raised_while_stopped_fails(self):
        ports = by_cycle(self.AHEAD + self.LATE_AR)
        raises = by_cycle(self.AHEAD_RAISES + ["90 0 RAISE AR"])
        status, out = run_raise_logs(self.CMDS, ports, raises)
        self.assertNotEqual(status, 0, out)
        self.assertIn("RESULT FAIL hand cycle=90 expected port 0 stopped at 80 (beat granularity, no step) raises "
                      "no new AR VALID downstream", out)
        # the handshake count after the stop alone lets it through
        self.assertNotIn("at most one AR", out)

    def test_aw_raised_while_stopped_fails(self):
        ports = by_cycle(self.AHEAD[:3] + self.NEW_WRITE)
        raises = ["40 0 RAISE AW", "41 0 RAISE W", "90 0 RAISE AW", "91 0 RAISE W"]
        status, out = run_raise_logs(self.CMDS, ports, raises)
        self.assertNotEqual(status, 0, out)
        self.assertIn("cycle=90 expected port 0 stopped at 80 (beat granularity, no step) raises no new AW VALID", out)
        # raised while AW 0a waited, so the W beat itself is legal
        status, out = run_raise_logs(self.CMDS, ports, ["40 0 RAISE AW", "41 0 RAISE W", "79 0 RAISE AW",
                                                        "91 0 RAISE W"])
        self.assertEqual(status, 0, out)

    def test_owed_beats_by_granularity(self):
        # burst granularity lets the owed beats through, beat granularity withholds them
        status, out = run_raise_logs(self.BURST, by_cycle(self.OWED), self.OWED_RAISES)
        self.assertEqual(status, 0, out)
        self.assertIn("checked VALID rises while stopped: 2", out)
        status, out = run_raise_logs(self.CMDS, by_cycle(self.OWED), self.OWED_RAISES)
        self.assertNotEqual(status, 0, out)
        self.assertIn("cycle=85 expected port 0 stopped at 80 (beat granularity, no step) raises no new W VALID", out)
        # a new command is withheld at burst granularity too
        status, out = run_raise_logs(self.BURST, by_cycle(self.OWED + self.NEW_WRITE),
                                     by_cycle(self.OWED_RAISES + ["90 0 RAISE AW", "91 0 RAISE W"]))
        self.assertNotEqual(status, 0, out)
        self.assertIn("cycle=90 expected port 0 stopped at 80 (burst granularity, no step) raises no new AW", out)

    def test_log_pairing(self):
        raises = [line for line in self.AHEAD_RAISES if line != "41 0 RAISE W"]
        status, out = run_raise_logs(self.CMDS, by_cycle(self.AHEAD), raises)
        self.assertNotEqual(status, 0, out)
        self.assertIn("cycle=41 expected port 0 W handshake of a VALID in valid.log seen no RAISE W", out)
        status, out = run_raise_logs(self.CMDS, by_cycle(self.AHEAD), by_cycle(self.AHEAD_RAISES + ["75 0 RAISE W"]))
        self.assertNotEqual(status, 0, out)
        self.assertIn("cycle=75 expected port 0 no new W VALID while one waits", out)

    def test_missing_log_fails(self):
        status, out = run_raise_logs(self.CMDS, by_cycle(self.AHEAD))
        self.assertNotEqual(status, 0, out)
        self.assertIn("seen no valid.log", out)
        status, out = run_raise_logs(self.CMDS, by_cycle(self.AHEAD), self.AHEAD_RAISES + ["125 0 RAISE B"])
        self.assertNotEqual(status, 0, out)
        self.assertIn("seen 125 0 RAISE B", out)


class ResetQuiet(unittest.TestCase):
    """The ports stay closed up to cycle L+1, logged two cycles after the release."""

    CMDS = ["0 TEST fn_reset_edge_clear 1", "1 DBGEN 1", "1 SPIDEN 0", "3 RST DBG 1", "40 RST FN 0", "50 RST FN 1",
            "200 END"]

    def test_first_open_cycle(self):
        status, out = run_logs(self.CMDS, ["53 0 AR 01 00001000 00 3 1 2"], "fn_reset_edge_clear")
        self.assertEqual(status, 0, out)
        status, out = run_logs(self.CMDS, ["52 0 AR 01 00001000 00 3 1 2"], "fn_reset_edge_clear")
        self.assertNotEqual(status, 0, out)
        self.assertIn("no handshake from cycle 40 to 52", out)


class SinkRing(unittest.TestCase):
    """Three bursts of a ring, one written again after a functional reset, the last one failing."""

    CMDS = [
        "0 TEST hand 1",
        "1 DBGEN 1",
        "1 SPIDEN 0",
        "3 RST DBG 1",
        "10 APBW 0410 20000000 f 2 0",
        "12 APBW 0414 0000000c f 2 0",
        "14 APBW 0400 0000000a f 2 0",
        "16 APBW 0400 00000003 f 2 0",
        "70 RST FN 0",
        "80 RST FN 1",
        "150 APBR 040c 00000100 2 0",
        "152 APBR 0430 00000020 2 0",
        "154 APBR 0420 20000100 2 0",
        "300 END",
    ]

    @staticmethod
    def burst(aw, addr, seed, resp=None, beats=16):
        lines = ["%d snk AW 00 %08x 0f 3 1 2 2" % (aw, addr)]
        for k in range(beats):
            lines.append("%d snk W %016x ff %d" % (aw + 1 + k, seed * 0x100 + k, k == 15))
        if resp is not None:
            lines.append("%d snk B 00 %d" % (aw + 20, resp))
        return lines

    def ports(self, again=0x20000080, again_seed=2, after_error=False):
        lines = self.burst(30, 0x20000000, 1, 0) + self.burst(50, 0x20000080, 2, beats=10)
        lines += self.burst(90, again, again_seed, 0) + self.burst(112, 0x20000100, 3, 2)
        if after_error:
            lines += self.burst(134, 0x20000180, 4)
        return by_cycle(lines)

    def test_pass(self):
        status, out = run_logs(self.CMDS, self.ports())
        self.assertEqual(status, 0, out)
        self.assertIn("checked sink pointer reads: 3", out)
        self.assertIn("checked sink bursts written again: 1", out)

    def test_faults(self):
        for name, ports, cmds, text in (
                ("wrong address", self.ports(again=0x20000100), self.CMDS, "sink AW at 20000080"),
                ("other data", self.ports(again_seed=5), self.CMDS, "written again with beat 0"),
                ("burst after error", self.ports(after_error=True), self.CMDS, "no sink burst after an error"),
                ("pointer", self.ports(), [x.replace("040c 00000100", "040c 00000080") for x in self.CMDS],
                 "APBR 040c = 00000100"),
                ("error address", self.ports(), [x.replace("0420 20000100", "0420 00000000") for x in self.CMDS],
                 "APBR 0420 = 20000100")):
            status, out = run_logs(cmds, ports)
            self.assertNotEqual(status, 0, "%s accepted: %s" % (name, out))
            self.assertIn(text, out, name)


class SinkRingDebugReset(unittest.TestCase):
    """Two bursts open at a debug reset, one more raised at edge 1, then a new ring after their responses."""

    CMDS = [
        "0 TEST hand 1",
        "1 DBGEN 1",
        "1 SPIDEN 0",
        "3 RST DBG 1",
        "10 APBW 0410 20000000 f 2 0",
        "12 APBW 0414 0000000c f 2 0",
        "14 APBW 0400 0000000a f 2 0",
        "16 APBW 0400 00000003 f 2 0",
        "60 RST DBG 0",
        "70 RST DBG 1",
        "82 APBR 040c 00000000 2 0",
        "84 APBR 0430 00000000 2 0",
        "86 APBR 0404 00000000 2 0",
        "120 APBR 0404 00000080 2 0",
        "200 APBW 0410 20000000 f 2 0",
        "202 APBW 0400 0000000a f 2 0",
        "204 APBW 0400 00000003 f 2 0",
        "260 APBR 040c 00000080 2 0",
        "300 END",
    ]

    @staticmethod
    def beats(first, strobes, ends=True):
        return ["%d snk W %016x %s %d" % (first + k, 0x500 + k, strb, ends and k == len(strobes) - 1)
                for k, strb in enumerate(strobes)]

    def ports(self, late_strobes=1, new_aw=210, stale_b=95, extra_aw=False):
        lines = ["30 snk AW 00 20000000 0f 3 1 2 2"] + self.beats(31, ["ff"] * 16) + ["50 snk B 00 0"]
        # open at the fall: six beats before edge 2, the first one after it may keep its strobes
        lines += ["52 snk AW 00 20000080 0f 3 1 2 2"] + self.beats(53, ["ff"] * 6, ends=False)
        lines += self.beats(63, ["ff"] * late_strobes + ["00"] * (10 - late_strobes))
        lines += ["61 snk AW 00 20000100 0f 3 1 2 2"] + self.beats(73, ["00"] * 16)
        lines += ["90 snk B 00 0", "%d snk B 00 0" % stale_b]
        if extra_aw:
            lines += ["92 snk AW 00 20000180 0f 3 1 2 2", "93 snk AW 00 20000200 0f 3 1 2 2"]
        lines += ["%d snk AW 00 20000000 0f 3 1 2 2" % new_aw] + self.beats(new_aw + 1, ["ff"] * 16)
        lines += ["%d snk B 00 0" % (new_aw + 20)]
        return by_cycle(lines)

    def test_pass(self):
        status, out = run_logs(self.CMDS, self.ports())
        self.assertEqual(status, 0, out)
        self.assertIn("checked sink stale responses: 2", out)
        self.assertIn("checked sink status reads: 2", out)

    def test_faults(self):
        for name, ports, cmds, text in (
                ("strobes after edge 2", self.ports(late_strobes=2), self.CMDS, "WSTRB 00 on every stale beat"),
                ("new burst before the stale response", self.ports(new_aw=210, stale_b=240),
                 [x for x in self.CMDS if not x.startswith("120 ")], "stale AW at 20000180"),
                ("two more AWs", self.ports(extra_aw=True), self.CMDS, "no AW raised from edge 2"),
                ("pointer", self.ports(), [x.replace("040c 00000000", "040c 00000080") for x in self.CMDS],
                 "00000000 after the debug reset"),
                ("status", self.ports(), [x.replace("0404 00000000", "0404 00000080") for x in self.CMDS],
                 "APBR 0404 = 00000000 after the debug reset, stale bursts open")):
            status, out = run_logs(cmds, ports)
            self.assertNotEqual(status, 0, "%s accepted: %s" % (name, out))
            self.assertIn(text, out, name)


# Trigger sequencer

DMA = seq.port_line(4, 0)
CLUSTER = seq.port_line(0, 0)
HALT0 = seq.LINE_HALT
PIN = seq.LINE_PIN


def program(sequencer, stage, lines=(), count=0, timeout=0, action=0, restart=False):
    base = seq.STAGE_BASE + stage * seq.STAGE_STRIDE
    mask = seq.line_bits(lines)
    values = ((seq.MASK_LO, mask & 0xFFFFFFFF), (seq.MASK_HI, (mask >> 32) & 0xFFFFFFFF),
              (seq.MASK_EXT, mask >> seq.LINE_HALT), (seq.COUNT, count), (seq.TIMEOUT, timeout),
              (seq.ACTION, action | (seq.RESTART if restart else 0)))
    for offset, value in values:
        assert sequencer.write(base + offset, value)


def armed(stages, last=None):
    """A sequencer with the given stages, enabled, past its arming cycle: stage 0 counts in the next step."""
    sequencer = seq.Sequencer()
    for index, stage in enumerate(stages):
        program(sequencer, index, **stage)
    last = len(stages) - 1 if last is None else last
    assert sequencer.write(seq.SEQ_CTRL, seq.CTRL_EN | last << seq.LAST_LSB)
    arming = sequencer.step()
    assert not arming.counted
    return sequencer


def run(sequencer, events, cycles, stopped=(), dbg_en=True):
    """Steps cycles 0 to cycles-1 with events {cycle: lines}; returns the outcomes by cycle."""
    return [sequencer.step(events.get(t, ()), t in stopped, dbg_en, time=t) for t in range(cycles)]


def status(sequencer):
    value = sequencer.read(seq.SEQ_STATUS)
    return value & 3, bool(value & seq.STATUS_DONE), value >> seq.STATUS_COUNT_LSB


class SequencerCounts(unittest.TestCase):
    def test_count_zero_acts_as_one(self):
        sequencer = armed([dict(lines=[DMA], count=0, action=seq.ACTION_STOP)])
        out = run(sequencer, {3: [DMA]}, 5)
        self.assertEqual([t for t, o in enumerate(out) if o.completed is not None], [3])
        self.assertEqual(out[3].actions, seq.ACTION_STOP)
        self.assertTrue(out[3].done)
        self.assertEqual(status(sequencer), (0, True, 0))

    def test_count_one_and_two(self):
        sequencer = armed([dict(lines=[DMA], count=1), dict(lines=[CLUSTER], count=2, action=seq.ACTION_IRQ)])
        out = run(sequencer, {0: [DMA], 1: [CLUSTER], 4: [CLUSTER]}, 3)
        self.assertEqual(out[0].completed, 0)
        self.assertEqual(status(sequencer), (1, False, 1))
        out = run(sequencer, {1: [CLUSTER]}, 2)
        self.assertEqual(out[1].completed, 1)
        self.assertEqual(out[1].actions, seq.ACTION_IRQ)

    def test_several_lines_make_one_event(self):
        sequencer = armed([dict(lines=[DMA, CLUSTER, HALT0], count=3)])
        run(sequencer, {0: [DMA, CLUSTER, HALT0], 1: [DMA]}, 2)
        self.assertEqual(status(sequencer), (0, False, 2))

    def test_count_65535(self):
        sequencer = armed([dict(lines=[DMA], count=0xFFFF, action=seq.ACTION_STOP)])
        for _ in range(0xFFFE):
            self.assertIsNone(sequencer.step([DMA]).completed)
        self.assertEqual(status(sequencer), (0, False, 0xFFFE))
        self.assertEqual(sequencer.step([CLUSTER]).completed, None)
        out = sequencer.step([DMA])
        self.assertEqual((out.completed, out.done), (0, True))
        self.assertEqual(status(sequencer), (0, True, 0))

    def test_last_zero(self):
        sequencer = armed([dict(lines=[DMA], action=seq.ACTION_TRACE), dict(lines=[CLUSTER])], last=0)
        out = run(sequencer, {2: [DMA], 3: [CLUSTER]}, 5)
        self.assertTrue(out[2].done)
        self.assertIsNone(out[3].completed)
        self.assertEqual(sequencer.read(seq.SEQ_STATUS), seq.STATUS_DONE)
        self.assertEqual(sequencer.read(seq.SEQ_DONE_TIME_LO), 4)

    def test_absent_ports_never_present(self):
        sequencer = seq.Sequencer(num_ports=2)
        program(sequencer, 0, lines=[seq.port_line(1, 3), seq.port_line(2, 0), HALT0 + 3, PIN])
        self.assertEqual(sequencer.read(seq.STAGE_BASE + seq.MASK_LO), 1 << 7)
        self.assertEqual(sequencer.read(seq.STAGE_BASE + seq.MASK_EXT), 0x18)


class SequencerTimeout(unittest.TestCase):
    STAGES = [dict(lines=[DMA]), dict(lines=[CLUSTER], timeout=5, action=seq.ACTION_STOP)]

    def test_timeout_returns_to_stage_zero(self):
        sequencer = armed(self.STAGES)
        out = run(sequencer, {0: [DMA]}, 6)
        self.assertEqual([t for t, o in enumerate(out) if o.timed_out], [5])
        self.assertEqual(status(sequencer), (0, False, 0))

    def test_event_on_the_last_counted_cycle_completes(self):
        sequencer = armed(self.STAGES)
        out = run(sequencer, {0: [DMA], 5: [CLUSTER]}, 6)
        self.assertEqual((out[5].completed, out[5].timed_out), (1, False))

    def test_stage_zero_event_in_the_return_cycle_is_lost(self):
        sequencer = armed(self.STAGES)
        out = run(sequencer, {0: [DMA], 5: [DMA]}, 6)
        self.assertTrue(out[5].timed_out)
        self.assertEqual(status(sequencer), (0, False, 0))
        out = sequencer.step([DMA])
        self.assertEqual(out.completed, 0)
        self.assertEqual(status(sequencer), (1, False, 0))

    def test_timeout_ignored_on_stage_zero(self):
        sequencer = armed([dict(lines=[DMA], count=2, timeout=3), dict(lines=[CLUSTER])])
        run(sequencer, {0: [DMA]}, 20)
        self.assertEqual(status(sequencer), (0, False, 1))

    def test_zero_means_no_timeout(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER])])
        out = run(sequencer, {0: [DMA], 5000: [CLUSTER]}, 5001)
        self.assertFalse(any(o.timed_out for o in out))
        self.assertTrue(out[5000].done)

    def test_timer_stands_while_stopped(self):
        sequencer = armed(self.STAGES)
        stopped = set(range(2, 12))
        out = run(sequencer, {0: [DMA]}, 14, stopped)
        # counted cycles 1, 12, 13 so far
        self.assertFalse(any(o.timed_out for o in out))
        out = run(sequencer, {}, 3)
        self.assertEqual([t for t, o in enumerate(out) if o.timed_out], [1])

    def test_events_count_and_complete_while_stopped(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], count=2, timeout=3, action=seq.ACTION_HALT)])
        stopped = set(range(1, 30))
        out = run(sequencer, {0: [DMA], 10: [CLUSTER], 20: [CLUSTER]}, 30, stopped)
        self.assertEqual(out[20].completed, 1)
        self.assertEqual(out[20].actions, seq.ACTION_HALT)

    def test_restart_enters_the_stage_again(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], count=2, timeout=5, restart=True)])
        out = run(sequencer, {0: [DMA], 2: [CLUSTER], 4: [DMA]}, 10)
        self.assertTrue(out[4].restarted)
        self.assertEqual(out[4].actions, 0)
        # count and timer start again: timeout five counted cycles after the restart
        self.assertEqual([t for t, o in enumerate(out) if o.timed_out], [9])

    def test_restart_ignored_on_stage_zero(self):
        sequencer = armed([dict(lines=[DMA], count=2, restart=True), dict(lines=[CLUSTER])])
        sequencer.stages[0].mask |= 1 << CLUSTER
        run(sequencer, {0: [DMA]}, 1)
        self.assertEqual(status(sequencer), (0, False, 1))


class SequencerPriorities(unittest.TestCase):
    def test_completion_before_restart(self):
        shared = seq.port_line(7, 2)
        sequencer = armed([dict(lines=[DMA, shared]), dict(lines=[CLUSTER, shared], restart=True,
                                                           action=seq.ACTION_STOP)])
        out = run(sequencer, {0: [DMA], 3: [shared]}, 4)
        self.assertEqual((out[3].completed, out[3].restarted), (1, False))

    def test_restart_before_count(self):
        shared = seq.port_line(7, 2)
        sequencer = armed([dict(lines=[DMA, shared]), dict(lines=[CLUSTER, shared], count=2, restart=True)])
        out = run(sequencer, {0: [DMA], 2: [shared], 3: [shared], 4: [CLUSTER]}, 5)
        self.assertTrue(out[2].restarted and out[3].restarted)
        self.assertEqual(status(sequencer), (1, False, 1))
        self.assertEqual(sequencer.step([CLUSTER]).completed, 1)

    def test_restart_before_timeout(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], timeout=5, restart=True)])
        out = run(sequencer, {0: [DMA], 5: [DMA]}, 11)
        self.assertTrue(out[5].restarted)
        self.assertEqual([t for t, o in enumerate(out) if o.timed_out], [10])

    def test_timeout_before_count(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], count=3, timeout=5)])
        out = run(sequencer, {0: [DMA], 2: [CLUSTER], 5: [CLUSTER]}, 6)
        self.assertTrue(out[5].timed_out)
        self.assertEqual(status(sequencer), (0, False, 0))

    def test_two_stages_in_one_cycle(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], action=seq.ACTION_STOP)])
        out = run(sequencer, {1: [DMA, CLUSTER]}, 2)
        self.assertEqual(out[1].completed, 0)
        self.assertEqual(status(sequencer), (1, False, 0))
        self.assertEqual(sequencer.step([CLUSTER]).completed, 1)

    def test_one_change_per_cycle_with_restart_lines(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], restart=True), dict(lines=[PIN])])
        out = run(sequencer, {0: [DMA], 1: [DMA, PIN]}, 2)
        self.assertTrue(out[1].restarted)
        self.assertEqual(status(sequencer), (1, False, 0))


class SequencerControl(unittest.TestCase):
    def test_arming_cycle_counts_nothing(self):
        sequencer = seq.Sequencer()
        program(sequencer, 0, lines=[DMA], count=2)
        # EN is still clear in the write's own bus cycle, and the next cycle arms
        out = sequencer.step([DMA], writes=[(seq.SEQ_CTRL, seq.CTRL_EN, 0xF)])
        self.assertFalse(out.counted)
        self.assertFalse(sequencer.step([DMA]).counted)
        self.assertEqual(status(sequencer), (0, False, 0))
        self.assertTrue(sequencer.step([DMA]).counted)
        self.assertEqual(status(sequencer), (0, False, 1))

    def test_arm_restarts_a_running_sequence(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], count=4)])
        run(sequencer, {0: [DMA], 1: [CLUSTER]}, 2)
        self.assertEqual(status(sequencer), (1, False, 1))
        sequencer.step(writes=[(seq.SEQ_CTRL, seq.CTRL_EN | seq.CTRL_ARM | 1 << seq.LAST_LSB, 0xF)])
        self.assertFalse(sequencer.step([CLUSTER]).counted)
        self.assertEqual(status(sequencer), (0, False, 0))

    def test_arm_with_en_clear_does_nothing(self):
        sequencer = armed([dict(lines=[DMA], count=4)])
        run(sequencer, {0: [DMA]}, 1)
        sequencer.step(writes=[(seq.SEQ_CTRL, seq.CTRL_ARM, 0xF)])
        self.assertEqual(status(sequencer), (0, False, 1))
        self.assertFalse(sequencer.step([DMA]).counted)
        self.assertEqual(status(sequencer), (0, False, 1))
        self.assertFalse(sequencer.arming)

    def test_disable_keeps_the_state(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], count=3, action=seq.ACTION_STOP)])
        run(sequencer, {0: [DMA], 1: [CLUSTER]}, 2)
        out = sequencer.step([CLUSTER], writes=[(seq.SEQ_CTRL, 1 << seq.LAST_LSB, 0xF)])
        self.assertTrue(out.counted)
        self.assertEqual(status(sequencer), (1, False, 2))
        out = run(sequencer, {0: [CLUSTER], 1: [CLUSTER]}, 2)
        self.assertFalse(any(o.counted or o.actions for o in out))
        self.assertEqual(status(sequencer), (1, False, 2))
        # enabling again arms
        sequencer.step(writes=[(seq.SEQ_CTRL, seq.CTRL_EN | 1 << seq.LAST_LSB, 0xF)])
        sequencer.step()
        self.assertEqual(status(sequencer), (0, False, 0))

    def test_dbg_en_low_returns_to_stage_zero(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], count=3, action=seq.ACTION_STOP)])
        run(sequencer, {0: [DMA], 1: [CLUSTER]}, 2)
        out = sequencer.step([CLUSTER], dbg_en=False)
        self.assertFalse(out.counted)
        self.assertEqual(status(sequencer), (0, False, 0))
        out = sequencer.step([DMA])
        self.assertEqual(out.completed, 0)

    def test_dbg_en_low_keeps_a_disabled_sequencer(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER], count=3)])
        run(sequencer, {0: [DMA], 1: [CLUSTER]}, 2)
        sequencer.step(writes=[(seq.SEQ_CTRL, 1 << seq.LAST_LSB, 0xF)])
        run(sequencer, {}, 3, dbg_en=False)
        self.assertEqual(status(sequencer), (1, False, 1))

    def test_arming_while_dbg_en_is_low(self):
        sequencer = armed([dict(lines=[DMA], action=seq.ACTION_STOP)])
        sequencer.step([DMA])
        sequencer.step(dbg_en=False, writes=[(seq.SEQ_CTRL, seq.CTRL_EN | seq.CTRL_ARM, 0xF)])
        sequencer.step(dbg_en=False)
        self.assertEqual(status(sequencer), (0, False, 0))

    def test_done_stays_done(self):
        sequencer = armed([dict(lines=[DMA], action=seq.ACTION_STOP), dict(lines=[CLUSTER], action=seq.ACTION_IRQ)])
        out = run(sequencer, {0: [DMA], 5: [CLUSTER], 6: [DMA], 7: [CLUSTER]}, 9)
        self.assertTrue(out[5].done)
        self.assertFalse(any(o.counted for o in out[6:]))
        self.assertEqual(sequencer.read(seq.SEQ_DONE_TIME_LO), 7)
        sequencer.step(dbg_en=False)
        sequencer.step()
        self.assertEqual(status(sequencer), (1, True, 0))
        # arming starts a new sequence and keeps the done time until the next completion
        sequencer.step(writes=[(seq.SEQ_CTRL, seq.CTRL_EN | seq.CTRL_ARM | 1 << seq.LAST_LSB, 0xF)])
        sequencer.step()
        self.assertEqual(status(sequencer), (0, False, 0))
        self.assertEqual(sequencer.read(seq.SEQ_DONE_TIME_LO), 7)
        sequencer.step([DMA], time=100)
        sequencer.step([CLUSTER], time=0xFFFFFFFF)
        self.assertEqual(sequencer.read(seq.SEQ_DONE_TIME_LO), 1)
        self.assertEqual(sequencer.read(seq.SEQ_DONE_TIME_HI), 1)

    def test_done_reads_the_current_last(self):
        sequencer = armed([dict(lines=[DMA]), dict(lines=[CLUSTER])])
        run(sequencer, {0: [DMA], 1: [CLUSTER]}, 2)
        self.assertFalse(sequencer.write(seq.SEQ_CTRL, 3 << seq.LAST_LSB))
        self.assertTrue(sequencer.write(seq.SEQ_CTRL, 1 << seq.LAST_LSB))
        self.assertTrue(sequencer.write(seq.SEQ_CTRL, 3 << seq.LAST_LSB))
        self.assertEqual(status(sequencer), (3, True, 0))

    def test_refused_writes(self):
        sequencer = armed([dict(lines=[DMA], count=5), dict(lines=[CLUSTER])])
        before = [sequencer.read(offset) for offset in range(0, 0x100, 4)]
        for offset in range(seq.STAGE_BASE, seq.STAGE_END, 4):
            out = sequencer.step(writes=[(offset, 0xFFFFFFFF, 0xF)])
            self.assertEqual(out.refused, [True], "%x" % offset)
        out = sequencer.step(writes=[(seq.SEQ_CTRL, 2 << seq.LAST_LSB, 0xF)])
        self.assertEqual(out.refused, [True])
        out = sequencer.step(writes=[(seq.SEQ_CTRL, 2 << seq.LAST_LSB, 0x2)])
        self.assertEqual(out.refused, [True])
        self.assertEqual([sequencer.read(offset) for offset in range(0, 0x100, 4)], before)
        self.assertTrue(sequencer.en)

        # LAST outside the strobes, the same LAST, and offsets outside the stages are taken
        out = sequencer.step(writes=[(seq.SEQ_CTRL, seq.CTRL_EN | 2 << seq.LAST_LSB, 0x1)])
        self.assertEqual(out.refused, [False])
        self.assertEqual(sequencer.last, 1)
        for offset in (seq.SEQ_STATUS, seq.SEQ_DONE_TIME_LO, 0x10, seq.STAGE_END, 0xFC):
            self.assertEqual(sequencer.step(writes=[(offset, 0xFFFFFFFF, 0xF)]).refused, [False])
        self.assertEqual(sequencer.read(0x10), 0)
        self.assertEqual(sequencer.step(writes=[(seq.SEQ_CTRL, 1 << seq.LAST_LSB, 0xF)]).refused, [False])
        self.assertFalse(sequencer.en)
        self.assertEqual(sequencer.step(writes=[(seq.STAGE_BASE + seq.COUNT, 7, 0xF)]).refused, [False])
        self.assertEqual(sequencer.read(seq.STAGE_BASE + seq.COUNT), 7)

    def test_refusal_follows_en_in_the_bus_cycle(self):
        sequencer = armed([dict(lines=[DMA], action=seq.ACTION_STOP)])
        out = sequencer.step([DMA], writes=[(seq.STAGE_BASE + seq.COUNT, 3, 0xF)])
        self.assertTrue(out.done)
        self.assertEqual(out.refused, [True])
        sequencer.write(seq.SEQ_CTRL, 0)
        out = sequencer.step(writes=[(seq.SEQ_CTRL, seq.CTRL_EN | 3 << seq.LAST_LSB, 0xF)])
        self.assertEqual(out.refused, [False])
        self.assertEqual(sequencer.last, 3)

    def test_field_widths_and_strobes(self):
        sequencer = seq.Sequencer()
        base = seq.STAGE_BASE + 2 * seq.STAGE_STRIDE
        sequencer.write(base + seq.COUNT, 0x12345678)
        sequencer.write(base + seq.ACTION, 0xFFFFFFFF)
        sequencer.write(base + seq.MASK_EXT, 0xFFFFFFFF)
        sequencer.write(base + seq.TIMEOUT, 0xAABBCCDD)
        sequencer.write(base + seq.TIMEOUT, 0x00001100, strobe=0x2)
        self.assertEqual(sequencer.read(base + seq.COUNT), 0x5678)
        self.assertEqual(sequencer.read(base + seq.ACTION), 0x10F)
        self.assertEqual(sequencer.read(base + seq.MASK_EXT), 0x1F)
        self.assertEqual(sequencer.read(base + seq.TIMEOUT), 0xAABB11DD)
        self.assertEqual(sequencer.read(base + 0x18), 0)

    def test_reset_clears_everything(self):
        sequencer = armed([dict(lines=[DMA], action=seq.ACTION_STOP)])
        sequencer.step([DMA], time=40)
        sequencer.reset()
        self.assertEqual([sequencer.read(offset) for offset in range(0, 0x100, 4)], [0] * 64)


class SequencerExample(unittest.TestCase):
    """A DMA write into a region, then a cluster read of it within 1,000 cycles."""

    def sequence(self, restart):
        stages = [dict(lines=[DMA], count=1), dict(lines=[CLUSTER], count=1, timeout=1000, restart=restart,
                                                  action=seq.ACTION_STOP)]
        sequencer = armed(stages)
        events = {t: [DMA] for t in (0, 200, 400, 600, 800)}
        events[1100] = [CLUSTER]
        return sequencer, run(sequencer, events, 1200)

    def test_with_restart_the_read_stops(self):
        sequencer, out = self.sequence(True)
        self.assertEqual([t for t, o in enumerate(out) if o.restarted], [200, 400, 600, 800])
        self.assertEqual([t for t, o in enumerate(out) if o.actions], [1100])
        self.assertTrue(out[1100].done)

    def test_without_restart_nothing_fires(self):
        sequencer, out = self.sequence(False)
        self.assertEqual([t for t, o in enumerate(out) if o.timed_out], [1000])
        self.assertFalse(any(o.actions for o in out))
        self.assertEqual(status(sequencer), (0, False, 0))


class SequencerChecker(unittest.TestCase):
    """The sequencer in the log replay: a one-stage sequence on filter 0 of port 0 stops the fabric.

    The AR of cycle 30 puts line 0 in merge cycle 34, the stop blocks from 36 (time 30) and
    RC_IRQ_STATUS reads 6 from cycle 35, so irq rises in 36.
    """

    SETUP = Checker.CMDS[:8] + [
        "18 APBW 0540 00000001 f 2 0",
        "19 APBW 0554 00000001 f 2 0",
        "20 APBW 0134 00000004 f 2 0",
        "22 APBW 0500 00000001 f 2 0",
    ]
    READS = [
        "60 APBR 0504 00000010 2 0",
        "64 APBR 0508 0000001e 2 0",
        "68 APBR 0118 00400000 2 0",
        "72 APBR 0130 00000006 2 0",
        "76 APBR 0114 00000009 2 0",
        "80 APBW 0540 00000002 f 2 1",
        "84 APBR 0540 00000001 2 0",
        "88 APBW 0500 00000000 f 2 0",
        "92 APBR 0500 00000000 2 0",
        "96 APBW 0130 00000004 f 2 0",
        "102 APBR 0130 00000002 2 0",
        "200 END",
    ]
    PORTS = ["1 top HALTREQ 0", "1 top IRQ 0"] + Checker.PORTS + ["36 3 BLOCK AR", "36 top IRQ 1", "95 top IRQ 0"]

    def run_logs(self, cmds, ports, trace=None):
        cmds = sorted(cmds, key=lambda line: int(line.split()[0]))
        ports = sorted(ports, key=lambda line: int(line.split()[0]))
        return Checker.run_checker(self, cmds, ports, Checker.TRACE if trace is None else trace, verbose=True)

    def replace(self, lines, old, new):
        self.assertEqual(sum(1 for line in lines if line == old), 1, old)
        return [new if line == old else line for line in lines]

    def test_pass(self):
        status, out = self.run_logs(self.SETUP + self.READS, self.PORTS)
        self.assertEqual(status, 0, out)
        self.assertIn("checked sequenced stops: 1", out)
        self.assertIn("checked sequencer reads: 4", out)
        self.assertIn("checked sequencer writes: 5", out)
        self.assertIn("checked irq changes: 2", out)
        self.assertIn("sequenced stop latency 6..6 cycles over 1 stops", out)

    def test_faults(self):
        for old, new in (("60 APBR 0504 00000010 2 0", "60 APBR 0504 00000000 2 0"),
                         ("64 APBR 0508 0000001e 2 0", "64 APBR 0508 0000001f 2 0"),
                         ("68 APBR 0118 00400000 2 0", "68 APBR 0118 00000001 2 0"),
                         ("72 APBR 0130 00000006 2 0", "72 APBR 0130 00000002 2 0"),
                         ("76 APBR 0114 00000009 2 0", "76 APBR 0114 00000008 2 0"),
                         ("80 APBW 0540 00000002 f 2 1", "80 APBW 0540 00000002 f 2 0"),
                         ("84 APBR 0540 00000001 2 0", "84 APBR 0540 00000002 2 0"),
                         ("88 APBW 0500 00000000 f 2 0", "88 APBW 0500 00000000 f 2 1"),
                         ("102 APBR 0130 00000002 2 0", "102 APBR 0130 00000006 2 0")):
            cmds = self.replace(self.SETUP + self.READS, old, new)
            status, out = self.run_logs(cmds, self.PORTS)
            self.assertNotEqual(status, 0, "%s accepted: %s" % (new, out))
        for old, new in (("36 3 BLOCK AR", "35 3 BLOCK AR"), ("36 top IRQ 1", "37 top IRQ 1"),
                         ("95 top IRQ 0", "94 top IRQ 0")):
            status, out = self.run_logs(self.SETUP + self.READS, self.replace(self.PORTS, old, new))
            self.assertNotEqual(status, 0, "%s accepted: %s" % (new, out))

    def test_disabled_sequencer_does_nothing(self):
        cmds = [line for line in self.SETUP if " 0500 " not in line] + ["60 APBR 0504 00000000 2 0",
                                                                      "68 APBR 0118 00000000 2 0", "200 END"]
        ports = ["1 top HALTREQ 0", "1 top IRQ 0"] + Checker.PORTS
        status, out = self.run_logs(cmds, ports)
        self.assertEqual(status, 0, out)
        status, out = self.run_logs(cmds, ports + ["36 3 BLOCK AR"])
        self.assertNotEqual(status, 0, out)

    def test_stimulus_marks(self):
        cmds = self.SETUP + self.READS + ["50 MARK seq_expect_done"]
        status, out = self.run_logs(cmds, self.PORTS)
        self.assertEqual(status, 0, out)
        cmds = self.SETUP + self.READS + ["50 MARK seq_expect_not_done"]
        status, out = self.run_logs(cmds, self.PORTS)
        self.assertNotEqual(status, 0, out)
        self.assertIn("stimulus", out)

    def test_seq_test_needs_a_status_read(self):
        cmds = [line for line in self.SETUP + self.READS if " 0504 " not in line]
        cmds = [line.replace("TEST hand", "TEST seq_hand") for line in cmds]
        with tempfile.TemporaryDirectory() as logdir:
            for name, lines in (("cmds.log", cmds), ("ports.log", self.PORTS)):
                with open(os.path.join(logdir, name), "w") as handle:
                    handle.write("\n".join(sorted(lines, key=lambda x: int(x.split()[0]))) + "\n")
            sys.argv = ["nd_check.py", "--logdir", logdir, "--test", "seq_hand", "--no-valid-log"]
            with redirect_stdout(io.StringIO()) as out:
                status = c.main()
        self.assertNotEqual(status, 0, out.getvalue())
        self.assertIn("a compared SEQ_STATUS read", out.getvalue())

    def test_halt_action_and_continue_while_running(self):
        cmds = [line.replace("0554 00000001", "0554 00000002") for line in self.SETUP]
        cmds += ["17 APBW 0110 00000500 f 2 0", "90 APBW 0100 00000002 f 2 0", "60 APBR 0504 00000010 2 0",
                 "200 END"]
        ports = ["1 top HALTREQ 0", "1 top IRQ 0", "36 top IRQ 1"] + Checker.PORTS
        status, out = self.run_logs(cmds, ports + ["36 top HALTREQ 5", "90 top HALTREQ 0"])
        self.assertEqual(status, 0, out)
        for wrong in (["36 top HALTREQ f", "90 top HALTREQ 0"], ["36 top HALTREQ 5"]):
            status, out = self.run_logs(cmds, ports + wrong)
            self.assertNotEqual(status, 0, "%s accepted: %s" % (wrong, out))
            self.assertIn("halt_req", out)

    def pin_logs(self, done_time):
        cmds = Checker.CMDS[:4] + ["1 PIN 0", "16 APBW 0008 00000001 f 2 0", "18 APBW 0548 00000010 f 2 0",
                                   "19 APBW 0554 00000001 f 2 0", "22 APBW 0500 00000001 f 2 0", "30 PIN 1",
                                   "40 PIN 0", "60 APBR 0508 %08x 2 0" % done_time, "64 APBR 0118 00500000 2 0",
                                   "200 END"]
        return self.run_logs(cmds, ["1 top HALTREQ 0", "1 top IRQ 0"], [])

    def test_pin_line_two_or_three_cycles_after_the_change(self):
        status, out = self.pin_logs(28)
        self.assertEqual(status, 0, out)
        self.assertIn("halt/pin lines at c+2", out)
        status, out = self.pin_logs(29)
        self.assertEqual(status, 0, out)
        self.assertIn("halt/pin lines at c+3", out)
        status, out = self.pin_logs(27)
        self.assertNotEqual(status, 0, out)

    def tap_logs(self, tap_cycle):
        cmds = Checker.CMDS[:8] + ["18 APBW 0540 00000001 f 2 0", "19 APBW 0554 00000001 f 2 0",
                                   "%d TAPW 0500 00000001 0" % tap_cycle, "1000 APBR 0504 00000010 2 0",
                                   "1010 APBR 0508 000002bc 2 0", "1100 END"]
        ports = ["700 0 AR 05 00001000 00 3 1 2", "705 0 R 05 0000000000000001 0 1"]
        return self.run_logs(cmds, ports, [])

    def test_tap_write_placed_in_its_window(self):
        status, out = self.tap_logs(600)
        self.assertEqual(status, 0, out)
        # the event falls inside the window, so the arming cycle decides the outcome
        status, out = self.tap_logs(900)
        self.assertNotEqual(status, 0, out)


class ShareWindows(unittest.TestCase):
    """Sliding-window share of the sink port and the weight registers."""

    class Log:
        def __init__(self, beats, cmds):
            self.port_lines = [[str(c), "snk", "W", "0", "ff", "0"] for c in beats]
            self.cmd_lines = cmds
            self.checked = {}

        def count(self, what, n=1):
            self.checked[what] = self.checked.get(what, 0) + n

    def share_failures(self, beats, cmds=()):
        failures = []
        with redirect_stdout(io.StringIO()):
            nd_share.check_share(self.Log(beats, list(cmds)), failures)
        return failures

    def test_default_share(self):
        # 16 back to back, then one beat every 4.3 cycles: 256 in the busiest window
        beats = list(range(16)) + [16 + (k * 1024) // 240 for k in range(2000)]
        self.assertEqual(self.share_failures(beats), [])
        self.assertEqual(len(self.share_failures(list(range(257)))), 1)

    def test_written_share(self):
        write = [["0", "APBW", "041c", "00000028", "f", "3", "0"]]
        self.assertEqual(self.share_failures(list(range(10, 4000, 26)), write), [])
        self.assertEqual(len(self.share_failures(list(range(10, 51)), write)), 1)
        # an idle sink never tests the regulator
        self.assertEqual(len(self.share_failures(list(range(10, 4000, 200)), write)), 1)

    def test_weights(self):
        writes = [["5", "APBW", "0204", "04030201", "f", "3", "0"], ["6", "APBW", "0208", "00000009", "1", "3", "0"]]
        log = self.Log([], writes)
        self.assertEqual(nd_share.weights(log), [1, 1, 1, 1, 1, 2, 3, 4, 9, 1, 1, 1, 1, 1, 1, 1])


class TracePortStream(unittest.TestCase):
    """Words taken from the trace port pins, decoded block by block."""

    @staticmethod
    def records(count, port=2, first=0):
        out = []
        for i in range(first, first + count):
            kind = r.TYPE_FULL if i % 5 == 0 else r.TYPE_COMPACT
            out.append(r.Record(kind=kind, port=port, write=bool(i & 1), has_data=bool(i % 3 == 0), length=i & 0xFF,
                                size=3, burst=1, ident=i & 0x3F, tail=i, addr=0x100 * i, latency=i + 2, time=500 + i,
                                data=0x5A00 + i))
        return out

    @staticmethod
    def pins(words, first_cycle=100):
        """Capture items as the bench logs them, a block start on every 64th word."""
        return [(first_cycle + 4 * k, int(k % r.BLOCK_WORDS == 0), word) for k, word in enumerate(words)]

    def test_blocks_decode_like_the_buffer(self):
        records = self.records(60)
        stream = nd_stream.decode(self.pins(r.pack_blocks(records)))
        self.assertEqual(stream.problems, [])
        self.assertTrue(stream.complete)
        self.assertEqual([r.encode(x) for x in stream.records], [r.encode(x) for x in records])
        self.assertGreater(stream.blocks, 2)
        self.assertEqual(stream.cycles[stream.records[1].index], 100 + 4 * stream.records[1].index)

    def test_words_before_the_first_block_start(self):
        words = r.pack_blocks(self.records(60))
        items = self.pins(words)[10:]
        stream = nd_stream.decode(items)
        self.assertFalse(stream.complete)
        self.assertEqual(stream.skipped, 54)
        self.assertEqual(stream.records[0].index, 0)
        self.assertEqual(r.encode(stream.records[0]), words[64:64 + stream.records[0].nwords()])

    def test_replaced_record_inside_a_block(self):
        records = self.records(6)
        words = r.pack_blocks(records)
        start = len(r.encode(records[0]))
        length = len(r.encode(records[1]))
        words[start:start + length] = [0] * length
        stream = nd_stream.decode(self.pins(words))
        self.assertEqual(stream.problems, [])
        self.assertEqual(stream.held_words, length)
        self.assertEqual(len(stream.records), 5)
        self.assertEqual(stream.records[1].index, start + length)

        # zeros up to the block end may be pads, so they are not counted
        stream = nd_stream.decode(self.pins(words[:start + length]))
        self.assertEqual(stream.held_words, 0)

    def test_record_across_a_block_boundary(self):
        words = []
        for _ in range(21):
            words += r.encode(r.Record(kind=r.TYPE_FULL, tail=1, time=2))
        words += r.encode(r.Record(kind=r.TYPE_FULL, tail=1, time=2))
        stream = nd_stream.decode(self.pins(words))
        self.assertTrue(any("block boundary" in p[1] for p in stream.problems), stream.problems)

    def test_block_without_its_start(self):
        words = r.pack_blocks(self.records(80))
        items = [(c, 0 if k == 64 else s, w) for k, (c, s, w) in enumerate(self.pins(words))]
        stream = nd_stream.decode(items)
        self.assertTrue(any("block start every" in p[1] for p in stream.problems), stream.problems)

    def test_cut_word_ends_its_block(self):
        # The port reset cuts the third word of a 4-word record, and the words after the reset
        # start a new block. Nothing before the cut is lost except that record.
        first = self.records(3, first=3)
        second = self.records(4, first=20)
        before = r.pack_blocks(first)
        items = self.pins(before[:-2]) + [(300, None, 2), (320, 0, 0x1234)] + self.pins(r.pack_blocks(second), 400)
        stream = nd_stream.decode(items)
        self.assertEqual(stream.problems, [])
        self.assertEqual(stream.truncated, 1)
        self.assertFalse(stream.complete)
        self.assertEqual([x.tail for x in stream.records], [3, 4, 20, 21, 22, 23])
        self.assertEqual(stream.records[2].index, 64)

    def test_capture_ending_inside_a_record(self):
        words = r.pack_blocks(self.records(4))
        stream = nd_stream.decode(self.pins(words[:-1]))
        self.assertTrue(any("record boundary" in p[1] for p in stream.problems), stream.problems)

    def test_buffer_session_between_stream_sessions(self):
        first, middle, last = self.records(3), self.records(5, port=4, first=10), self.records(2, first=30)
        capture = nd_stream.Capture(items=self.pins(r.pack_blocks(first), 100) + self.pins(r.pack_blocks(last), 900))
        segment = (500, list(enumerate(r.pack_blocks(middle))))
        items, aligned = nd_stream.merge(capture, segment)
        self.assertTrue(aligned)
        stream = nd_stream.decode(items, aligned)
        self.assertEqual(stream.problems, [])
        self.assertEqual([x.tail for x in stream.records], [0, 1, 2, 10, 11, 12, 13, 14, 30, 31])
        second = len(r.encode(first[0])) + len(r.encode(first[1]))
        self.assertEqual([x.index for x in stream.records[2:4]], [second, 64])
        cmds = [["500", "MARK", "buffer_session"]]
        self.assertEqual(nd_stream.buffer_segment(cmds, {"APB": segment[1]}), segment)
        self.assertIsNone(nd_stream.buffer_segment([], {"APB": segment[1]}))

    def test_read_capture(self):
        with tempfile.TemporaryDirectory() as logdir:
            path = os.path.join(logdir, nd_stream.LOG_NAME)
            with open(path, "w") as handle:
                handle.write("120 1 00000000abcd0201\nCUT 130 3\n150 0 0000000000000000\n")
            capture = nd_stream.read_capture(path)
        self.assertEqual(capture.words(), [(120, 1, 0xABCD0201), (150, 0, 0)])
        self.assertEqual(capture.cuts(), [(130, None, 3)])
        self.assertIsNone(nd_stream.read_capture(path))


class TracePortChecker(unittest.TestCase):
    """The hand-worked run of Checker with its two records taken from the pins instead of the buffer."""

    FINAL = ["120 APBR 0438 {held:08x} 2 0", "122 APBR 043c 00000000 2 0"] + [
        "%d APBR %04x 00000000 2 0" % (124 + 2 * p, 0x240 + 4 * p) for p in range(16)]

    def run_checker(self, words, held=0, final=True):
        cmds = Checker.cmds(Checker()) + [line.format(held=held) for line in self.FINAL if final]
        with tempfile.TemporaryDirectory() as logdir:
            with open(os.path.join(logdir, "cmds.log"), "w") as handle:
                handle.write("\n".join(cmds) + "\n")
            with open(os.path.join(logdir, "ports.log"), "w") as handle:
                handle.write("\n".join(Checker.PORTS) + "\n")
            with open(os.path.join(logdir, nd_stream.LOG_NAME), "w") as handle:
                handle.write("".join("%d %d %016x\n" % (60 + 4 * k, int(k == 0), w) for k, w in enumerate(words)))
            sys.argv = ["nd_check.py", "--logdir", logdir, "--test", "hand", "--no-valid-log"]
            out = io.StringIO()
            with redirect_stdout(out):
                status = c.main()
        return status, out.getvalue()

    def test_pass(self):
        status, out = self.run_checker(Checker.TRACE)
        self.assertEqual(status, 0, out)
        self.assertIn("port accounting: 2 records", out)

    def test_word_changed_on_the_pins(self):
        words = list(Checker.TRACE)
        words[2] ^= 1 << 40
        status, out = self.run_checker(words)
        self.assertNotEqual(status, 0, out)

    def test_replaced_record_needs_its_count(self):
        words = Checker.TRACE[:3] + [0, 0]
        status, out = self.run_checker(words, held=1)
        self.assertEqual(status, 0, out)
        status, out = self.run_checker(words, held=0)
        self.assertNotEqual(status, 0, out)

    def test_counts_must_be_read(self):
        status, out = self.run_checker(Checker.TRACE, final=False)
        self.assertNotEqual(status, 0, out)
        self.assertIn("SNK_PORT_HELD", out)


class PortSessions(unittest.TestCase):
    """Sessions of the trace port review built from the command and staging logs."""

    @staticmethod
    def sessions(cmds, stage):
        chk = types.SimpleNamespace(cmd_lines=[line.split() for line in cmds])
        review = c.PortReview(chk)
        review.build_sessions([line.split() for line in stage])
        return review.sessions

    def test_memory_session_padded_after_its_last_record(self):
        # The CLEAR opens a memory-mode session and ENABLE falls (acting in cycle 198) while the
        # sixth record is staged. No record follows, so the open burst must still be padded.
        cmds = ["100 APBW 0400 0000000a f 3 0", "110 APBW 0400 00000003 f 3 0", "200 APBW 0400 00000002 f 3 0"]
        stage = []
        for k in range(6):
            first = 150 + 10 * k if k < 5 else 197
            stage += ["%d 1 0000000000000201" % first, "%d 0 0000000000001111" % (first + 1),
                      "%d 0 0000000000002222" % (first + 2)]
        session = self.sessions(cmds, stage)[-1]
        self.assertEqual((session.opened_by, session.mode, session.start), ("CLEAR", c.MODE_MEMORY, 98))
        self.assertEqual(len(session.words), 2 * c.BURST_WORDS)
        self.assertEqual(session.words[18:], [0] * 14)
        self.assertEqual(session.written, sorted(session.written))
        self.assertEqual(session.written[-1], 199)


class LossRecords(unittest.TestCase):
    """Standalone loss records against the idle rule and the drain bound, on hand-written records."""

    @staticmethod
    def place(record, index):
        record = r.decode_record(r.encode(record))
        record.index = index
        return record

    def full(self, time, tail=0, index=0, port=3):
        return self.place(r.Record(kind=r.TYPE_FULL, port=port, time=time, tail=tail, length=1, latency=5), index)

    def compact(self, delta, index=0, port=3):
        return self.place(r.Record(kind=r.TYPE_COMPACT, port=port, tail=delta, latency=5), index)

    def loss(self, time, tail, index=0, port=3):
        return self.place(r.Record(kind=r.TYPE_LOSS, port=port, time=time, tail=tail), index)

    def test_times_follow_the_bases(self):
        records = [self.compact(4), self.full(100), self.compact(7), self.loss(140, 2), self.full(150, 0)]
        cycles = [cycle for _, cycle in nd_loss.port_times(records, 2)]
        self.assertEqual(cycles, [None, 102, 109, 142, 152])

    def test_quiet(self):
        # The last completion reaches the encoder in cycle 100, so cycle 117 is the first allowed.
        self.assertIsNone(nd_loss.check_quiet(3, 117, [40, 100]))
        self.assertIsNone(nd_loss.check_quiet(3, 117, [40, 100, 117]))
        failure = nd_loss.check_quiet(3, 116, [40, 100])
        self.assertIsNotNone(failure)
        self.assertIn("no earlier than cycle 117", failure[1])

    def test_order(self):
        # A full record done in cycle 127 reaches the encoder in 130, the cycle the loss record is built.
        timed = nd_loss.port_times([self.full(100), self.loss(130, 2), self.full(127), self.compact(3)], 0)
        self.assertIsNone(nd_loss.check_order(3, timed))
        timed = nd_loss.port_times([self.full(100), self.loss(130, 2), self.full(126)], 0)
        failure = nd_loss.check_order(3, timed)
        self.assertIsNotNone(failure)
        self.assertIn("presented in cycle 129", failure[2])

    def test_drained(self):
        # A three-word full record taken in cycles 110 to 112, then the loss record at index 3.
        delivered = {0: 110, 1: 111, 2: 112, 3: 116, 4: 117}
        timed = nd_loss.port_times([self.full(90, index=0), self.loss(112, 1, index=3)], 0)
        self.assertIsNone(nd_loss.check_drained(3, timed, delivered))

        # built while the second word was still in the FIFO
        timed = nd_loss.port_times([self.full(90, index=0), self.loss(111, 1, index=3)], 0)
        failure = nd_loss.check_drained(3, timed, delivered)
        self.assertIsNotNone(failure)
        self.assertIn("word 1", failure[1])

        # on fn_data three cycles after its push, which is a cycle after its build
        timed = nd_loss.port_times([self.full(90, index=0), self.loss(113, 1, index=3)], 0)
        failure = nd_loss.check_drained(3, timed, delivered)
        self.assertIsNotNone(failure)
        self.assertIn("from cycle 117", failure[1])

    def test_bound(self):
        # The sink takes a word every cycle and all 16 weights are 1, so 512 words are allowed
        # from cycle 106, the first after the last record's push.
        taken = list(range(2000))
        weights = [(0, 16)]
        failure, checked = nd_loss.check_bound(3, 620, 100, taken, weights, [])
        self.assertEqual((failure, checked), (None, True))
        failure, checked = nd_loss.check_bound(3, 621, 100, taken, weights, [])
        self.assertTrue(checked)
        self.assertIn("within 512 words", failure[1])

        # a heavier weight sum in force during the drain allows more
        failure, _ = nd_loss.check_bound(3, 621, 100, taken, [(0, 16), (300, 20)], [])
        self.assertIsNone(failure)

        # a loss reported later by the monitor starts the count again, so nothing is claimed
        self.assertEqual(nd_loss.check_bound(3, 900, 100, taken, weights, [400]), (None, False))

    def test_reported(self):
        self.assertEqual(nd_loss.check_reported(3, 5, 5, 900, (1000, 1200)), (None, True))
        failure, checked = nd_loss.check_reported(3, 6, 5, 900, (1000, 1200))
        self.assertTrue(checked)
        self.assertIn("FN_LOSS 6", failure[1])

        # the sink stopped too soon after its last word, or after the last completion
        self.assertEqual(nd_loss.check_reported(3, 6, 5, 900, (1180, 1200)), (None, False))
        self.assertEqual(nd_loss.check_reported(3, 6, 5, 1150, (1000, 1200)), (None, False))

    def inputs(self, fn_loss):
        records = [self.full(100, 0, index=0), self.loss(140, 2, index=3)]
        empty = [[] for _ in range(c.NUM_PORTS)]
        presented = [list(p) for p in empty]
        presented[3] = [103]
        losses = [0] * c.NUM_PORTS
        losses[3] = fn_loss
        return nd_loss.Inputs(records=records, time_zero=0, presented=presented, possible=presented,
                              other_losses=empty, delivered={0: 104, 1: 105, 2: 106, 3: 146, 4: 147},
                              fn_loss=losses, complete=True, drained=(147, 400))

    def test_review(self):
        failures, counts = nd_loss.review(self.inputs(2), strict=True)
        self.assertEqual(failures, [])
        self.assertEqual(counts["standalone loss records"], 1)
        self.assertEqual(counts["ports with every loss reported"], c.NUM_PORTS)

        failures, _ = nd_loss.review(self.inputs(3), strict=True)
        self.assertEqual(len(failures), 1, failures)
        self.assertIn("FN_LOSS 3", failures[0][1])

        # a count still pending where the logs cannot show the sink ready and idle
        inputs = self.inputs(3)
        inputs.drained = None
        failures, _ = nd_loss.review(inputs, strict=True)
        self.assertTrue(any("ports 3 not shown" in f[2] for f in failures), failures)
        self.assertEqual(nd_loss.review(inputs)[0], [])

    def test_review_counted_twice(self):
        # a count given back by a dropped record and carried again on top of its first copy
        failures, _ = nd_loss.review(self.inputs(1))
        self.assertEqual(len(failures), 1, failures)
        self.assertIn("at most FN_LOSS 1", failures[0][1])
        self.assertIn("2 carried", failures[0][2])

    def test_weights(self):
        cmds = [line.split() for line in ("10 APBW 0204 00040000 4 2 0", "20 APBW 0200 00000000 f 2 0",
                                          "30 RST DBG 0")]
        self.assertEqual(nd_loss.read_weights(cmds), [(0, 16), (8, 19), (18, 19), (30, 16)])

    def test_delivered_from_trace_log(self):
        words = [(0, 0x123), (1, 0), (2, 0x456)]
        with tempfile.TemporaryDirectory() as logdir:
            with open(os.path.join(logdir, "trace.log"), "w") as handle:
                handle.write("SNK 0 0000000000000123 50\nSNK 1 0000000000000000 0\nSNK 2 0000000000000456 52\n")
            self.assertEqual(nd_loss.read_delivered(logdir, words), {0: 50, 2: 52})
            self.assertEqual(nd_loss.read_delivered(logdir, [(0, 0x124)] + words[1:]), {})


if __name__ == "__main__":
    unittest.main()
