// mw_tro held segments: hold, move to DRAM, drain, re-injection and deferral
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vmw_tro.h"
#include "tro_bench.h"
#include "verilated.h"

#ifndef HELD_FLOWS
#define HELD_FLOWS 2
#endif

namespace {

using namespace tro_bench;

// ---------------------------------------------------------------------------
// Random phase: a TCP model of holds, drains and deferral written from the
// ordering rules, checked per flow against the unit's output, drain messages,
// re-injected frames and freed cells.

struct ExpStart {
  uint32_t seq;
  int act, scan_off, scan_len;
  uint32_t stream_off;
  bool disc, anom;
  int reason = 0;
};

// A held frame and its entry, which starts later when the frame starts inside
// an earlier entry
struct HeldSeg {
  uint32_t seq, len;
  unsigned handle, frame_len, pos;
  uint32_t entry_seq = 0, entry_len = 0;
  bool split = false;
};

struct Pkt {
  Seg seg;
  bool good;
};

struct FlowModel {
  bool valid = false;
  uint32_t next = 0, base = 0;
  std::vector<HeldSeg> held;
  bool draining = false;
  int left = 0;
  std::deque<Pkt> deferred;
  std::deque<HeldSeg> expect_rij;
  std::vector<ExpStart> starts;
  unsigned marks = 0, ends = 0;
};

struct Model {
  FlowModel flow[4];
  uint16_t fail_mode = 0;
  unsigned holds = 0, overflows = 0, copies = 0, defers = 0, drains = 0, passes = 0;
  std::map<unsigned, std::pair<unsigned, HeldSeg>> by_handle;  // held frames by handle
  std::vector<unsigned> held_handles;

  static int64_t dist(uint32_t a, uint32_t b) { return int64_t(int32_t(a - b)); }

  // One packet of slot s, START and END together
  void packet(unsigned s, const Pkt &p, bool from_defer, int group) {
    FlowModel &f = flow[s];
    if (!from_defer) passes++;
    if (!p.seg.reinj && f.draining && !from_defer) {
      f.deferred.push_back(p);
      defers++;
      return;
    }
    bool closed = (fail_mode >> group) & 1;
    uint32_t first = p.seg.seq, len = p.seg.len, end = first + len;
    bool init = !f.valid;
    uint32_t next = init ? first : f.next, base = init ? first : f.base;
    ExpStart e{first, kNoscan, 0, 0, 0, false, false};
    bool commit = true, hold = false, drain_all = false, want = false, overflow = false, wait = false;
    bool copy = false;
    uint32_t new_next = next;
    uint32_t hold_from = first, hold_to = end;
    bool split = false;
    bool reached0 = false;
    for (auto &h : f.held) reached0 |= h.entry_seq == next;
    int64_t start_d = dist(first, next), end_d = dist(end, next);
    // Entries that start inside [lo, end): those that reach the end directly or
    // through joined entries form the run, the others lie before it
    auto held_span = [&](uint32_t lo, bool &has_run, uint32_t &run_start, bool &has_before, uint32_t &before_end) {
      std::vector<const HeldSeg *> members;
      for (auto &h : f.held)
        if (dist(h.entry_seq, lo) >= 0 && dist(h.entry_seq, end) < 0) members.push_back(&h);
      std::vector<bool> run(members.size());
      for (size_t i = 0; i < members.size(); i++) run[i] = dist(members[i]->entry_seq + members[i]->entry_len, end) >= 0;
      for (int k = 0; k < 4; k++)
        for (size_t i = 0; i < members.size(); i++)
          for (size_t j = 0; j < members.size(); j++) {
            uint32_t ei = members[i]->entry_seq + members[i]->entry_len;
            if (run[j] && dist(members[j]->entry_seq, ei) <= 0 &&
                dist(members[j]->entry_seq + members[j]->entry_len, ei) > 0)
              run[i] = true;
          }
      has_run = has_before = false;
      for (size_t i = 0; i < members.size(); i++) {
        uint32_t st = members[i]->entry_seq, en = st + members[i]->entry_len;
        if (run[i]) {
          if (!has_run || dist(st, run_start) < 0) run_start = st;
          has_run = true;
        } else {
          if (!has_before || dist(en, before_end) > 0) before_end = en;
          has_before = true;
        }
      }
    };
    if (init || (start_d <= 0 && end_d > 0)) {
      bool has_run, has_before;
      uint32_t run_start = 0, before_end = 0;
      held_span(next, has_run, run_start, has_before, before_end);
      uint32_t cap = has_run ? run_start : end;
      bool reached = false;
      for (auto &h : f.held) reached |= dist(h.entry_seq, cap) <= 0;
      // Start of the nearest entry inside the new bytes
      uint32_t lead = end;
      for (auto &h : f.held)
        if (dist(h.entry_seq, next) >= 0 && dist(h.entry_seq, end) < 0 && dist(h.entry_seq, lead) < 0)
          lead = h.entry_seq;
      if (has_run && !has_before && run_start == next) {
        // Every new byte is held from next on: a copy of held bytes, dropped,
        // and its END asks for the drain
        e.act = kDrop;
        e.reason = kRsnHeldCopy;
        commit = false;
        copy = true;
        wait = true;
        want = true;
      } else if ((has_before || has_run) && f.held.size() < 4) {
        // Split resend or tail hold, pass 1: scanned up to the nearest held
        // entry and held. A split keeps its bytes from the farthest entry
        // before the run to the run or end, a tail hold none. Every drain
        // entry of this test is free or the flow's own, so its drain starts.
        hold = split = true;
        hold_from = has_before ? before_end : cap;
        hold_to = cap;
        e.anom = true;
        if (lead == next) {
          e.act = kHold;
        } else {
          e.act = kScan;
          e.scan_off = int(next - first);
          e.scan_len = int(lead - next);
          e.stream_off = next - base;
          new_next = lead;
        }
        want = true;
      } else if (has_before && lead == next) {
        // Held bytes at next: dropped, and the END asks for the drain
        e.act = kDrop;
        e.reason = kRsnOoo;
        commit = false;
        overflow = true;
        wait = true;
        want = true;
      } else if (has_before || has_run) {
        // A frame over held entries with no free entry wins under either mode
        overflow = true;
        e.act = kScan;
        e.anom = true;
        e.scan_off = int(next - first);
        e.scan_len = int(end - next);
        e.stream_off = next - base;
        new_next = end;
        drain_all = true;
      } else {
        e.act = kScan;
        e.scan_off = int(next - first);
        e.scan_len = int(end - next);
        e.stream_off = next - base;
        e.anom = start_d < 0;
        new_next = end;
        want = reached;
      }
    } else if (end_d <= 0) {
      want = reached0;
    } else {
      bool dup = false;
      for (auto &h : f.held)
        dup |= dist(first, h.entry_seq) >= 0 && dist(h.entry_seq + h.entry_len, end) >= 0;
      // The farthest end of the entries the segment starts inside
      uint32_t skip_to = first;
      for (auto &h : f.held)
        if (dist(first, h.entry_seq) >= 0 && dist(h.entry_seq + h.entry_len, first) > 0 &&
            dist(h.entry_seq + h.entry_len, skip_to) > 0)
          skip_to = h.entry_seq + h.entry_len;
      bool has_run, has_before;
      uint32_t run_start = 0, before_end = 0;
      held_span(first + 1, has_run, run_start, has_before, before_end);
      if (has_before && dist(before_end, skip_to) > 0) skip_to = before_end;
      uint32_t cap = has_run ? run_start : end;
      bool blocked = has_run || has_before;
      if (dup || (has_run && dist(cap, skip_to) <= 0)) {
        // A copy of held bytes beyond next is dropped and asks for the drain
        e.act = kDrop;
        e.reason = kRsnHeldCopy;
        commit = false;
        copy = true;
        wait = true;
        want = reached0;
      } else if (end_d < 65536 && f.held.size() < 4 && !blocked) {
        e.act = kHold;
        hold = true;
        hold_from = skip_to;
        want = reached0;
      } else if (reached0) {
        // Held bytes at next wait for a drain entry: dropped, and the END asks for the drain
        e.act = kDrop;
        e.reason = kRsnOoo;
        commit = false;
        overflow = true;
        wait = true;
        want = true;
      } else if (closed) {
        e.act = kDrop;
        e.reason = kRsnOoo;
        commit = false;
        overflow = true;
      } else {
        e.act = kScan;
        e.disc = true;
        e.scan_off = int(skip_to - first);
        e.scan_len = int(end - skip_to);
        e.stream_off = skip_to - base;
        new_next = end;
        drain_all = true;
        overflow = true;
      }
    }
    f.starts.push_back(e);
    bool good = p.good;
    bool drain = good && (commit || wait) && !f.held.empty() && (drain_all || want);
    if (good && commit) {
      f.valid = true;
      f.base = base;
      f.next = new_next;
    }
    if (good && overflow) overflows++;
    if (good && copy) copies++;
    if (good && hold) {
      unsigned pos = 0;
      while (true) {
        bool used = false;
        for (auto &h : f.held) used |= h.pos == pos;
        if (!used) break;
        pos++;
      }
      HeldSeg h{first, len, p.seg.handle, p.seg.frame_len, pos, hold_from, hold_to - hold_from, split};
      f.held.push_back(h);
      holds++;
      by_handle[p.seg.handle] = {s, h};
      held_handles.push_back(p.seg.handle);
    }
    int left_after = f.left - ((p.seg.reinj && f.draining) ? 1 : 0);
    if (drain) {
      // Every held frame, by distance from the next before this packet, then entry
      std::vector<HeldSeg> order = f.held;
      std::stable_sort(order.begin(), order.end(), [&](const HeldSeg &a, const HeldSeg &b) {
        // A split resend goes after every entry of the drain that its own END starts
        uint32_t da = a.split ? 0x10000u : uint16_t(a.entry_seq - next);
        uint32_t db = b.split ? 0x10000u : uint16_t(b.entry_seq - next);
        return da != db ? da < db : a.pos < b.pos;
      });
      for (auto &h : order) f.expect_rij.push_back(h);
      if (!f.draining) {
        f.marks++;
        drains++;
        f.draining = true;
        f.left = int(order.size());
      } else {
        f.left = left_after + int(order.size());
      }
      f.held.clear();
    } else if (f.draining) {
      f.left = left_after;
      if (left_after == 0 && f.deferred.empty()) {
        f.draining = false;
        f.ends++;
      }
    }
    // Release deferred packets once nothing is left to re-inject
    while (f.draining && f.left == 0 && !f.deferred.empty()) {
      Pkt q = f.deferred.front();
      f.deferred.pop_front();
      packet(s, q, true, group);
    }
  }
};

// A rule swap during a drain: the re-injected frame is stamped with the new
// epoch and decided ahead of deferred packets stamped with the old one, so
// the epoch change is flagged in decision order
void epoch_phase(Harness &h) {
  const unsigned slot = 4, flow = 0x44;
  h.fail_mode = 0;
  h.fill(slot, flow);
  auto check = [&](size_t index, uint32_t seq, int act, bool chg, const char *what) {
    auto v = h.starts_of(slot);
    if (index >= v.size()) {
      h.fail(std::string(what) + ": START missing");
    } else if (v[index].seq != seq || v[index].act != act || v[index].epoch_chg != chg) {
      char buf[200];
      std::snprintf(buf, sizeof buf, "%s: seq %u act %d epoch change %d, expected seq %u act %d epoch change %d",
                    what, v[index].seq, v[index].act, v[index].epoch_chg, seq, act, chg);
      h.fail(buf);
    }
  };

  Seg a0{5000, 100, 3000, 154}, a2{5200, 100, 3010, 154}, a1{5100, 100, 3020, 154};
  Seg a3{5300, 100, 3030, 154}, a4{5400, 100, 3040, 154};
  h.packet(slot, flow, a0);
  h.packet(slot, flow, a2);
  h.run(200);
  size_t frames = h.rij_frames.size();
  h.packet(slot, flow, a1);
  h.packet(slot, flow, a3);
  h.packet(slot, flow, a4);
  h.run(300);
  if (h.starts_of(slot).size() != 3) h.fail("epoch: followers not deferred behind the drain");
  if (h.rij_frames.size() != frames + 1) h.fail("epoch: held frame not re-injected");

  // Re-injected after the swap, with epoch 1
  Seg r2 = a2;
  r2.reinj = true;
  r2.handle = 3050;
  r2.epoch = 1;
  h.packet(slot, flow, r2);
  h.run(200);
  check(0, 5000, kScan, false, "epoch: first packet");
  check(1, 5200, kHold, false, "epoch: hold");
  check(2, 5100, kScan, false, "epoch: gap closer");
  check(3, 5200, kScan, true, "epoch: re-injected frame of the new epoch");
  check(4, 5300, kScan, true, "epoch: deferred packet of the old epoch after it");
  check(5, 5400, kScan, false, "epoch: second deferred packet");

  // New-epoch packets: a change against the last one decided, then none
  Seg a5{5500, 100, 3060, 154}, a6{5600, 100, 3070, 154};
  a5.epoch = a6.epoch = 1;
  h.packet(slot, flow, a5);
  h.run(50);
  check(6, 5500, kScan, true, "epoch: new epoch after the deferred packets");

  // The epoch leaves in the EVICT and comes back with the FILL, where it
  // wins over mw_flw's stored epoch; a bad END records nothing
  h.evict(slot, flow);
  h.run(50);
  if (get(h.last_evict, kCxTroEpochValid, 1) != 1 || get(h.last_evict, kCxTroEpoch, 8) != 1)
    h.fail("epoch: EVICT carries the last decided epoch");
  Bits context = h.last_evict;
  put(context, 298, 8, 0);
  h.fill_context(slot, flow, context);
  Seg b0 = a6;
  b0.epoch = 0;
  h.packet(slot, flow, b0, false);
  h.packet(slot, flow, a6);
  h.run(100);
  check(7, 5600, kScan, true, "epoch: old epoch with a bad END");
  check(8, 5600, kScan, false, "epoch: new epoch after the bad END, context from the FILL");

  // A held segment of the other epoch takes the flag but carries no chains,
  // so the gap closer of its epoch that resumes them is flagged too
  Seg c2{5800, 100, 3080, 154}, c1{5700, 100, 3090, 154};
  h.packet(slot, flow, c2);
  h.run(200);
  frames = h.rij_frames.size();
  h.evict(slot, flow);
  h.run(50);
  if (get(h.last_evict, kCxTroStale, 1) != 1 || get(h.last_evict, kCxTroEpoch, 8) != 0)
    h.fail("epoch: EVICT carries the stale mark");
  h.fill_context(slot, flow, h.last_evict);
  h.packet(slot, flow, c1);
  h.run(300);
  if (h.rij_frames.size() != frames + 1) h.fail("epoch: second held frame not re-injected");
  Seg rc2 = c2;
  rc2.reinj = true;
  rc2.handle = 3100;
  h.packet(slot, flow, rc2);
  h.run(200);
  check(9, 5800, kHold, true, "epoch: hold of the other epoch");
  check(10, 5700, kScan, true, "epoch: gap closer after a flagged hold");
  check(11, 5800, kScan, false, "epoch: re-injected frame after the gap closer");
}

// Drains owed while every drain entry is taken. Four flows drain and keep
// their entries until their re-injected frames come back. A fifth flow's gap
// then takes fail open past its four held segments, and a sixth flow overtakes
// a held segment in order. Neither drain can start, so the passed entries are
// marked owed, and a later good END or the hold timeout's FLUSH starts it.
void owed_phase(Harness &h) {
  h.fail_mode = 0;
  h.begin_phase(2000);
  unsigned timeouts = h.hold_count[6];

  // Four drains, each waiting for its re-injected frame
  std::vector<Seg> busy_held = h.take_drain_entries(0x400, 1500, "owed");

  // Fifth segment under fail open with every drain entry taken
  const unsigned es = 12, ef = 0x500;
  h.fill(es, ef);
  std::vector<Seg> e_held;
  h.packet(es, ef, Seg{5000, 100, 1600, 154});
  for (unsigned k = 0; k < 4; k++) {
    e_held.push_back(Seg{uint32_t(5200 + 100 * k), 50, 1610 + 2 * k, 104});
    h.packet(es, ef, e_held.back());
  }
  h.packet(es, ef, Seg{5600, 50, 1620, 104});
  h.run(300);
  h.expect_slot_start(es, 5, 5600, kScan, -1, 50, "fifth segment fail open");
  if (h.rij_frames.size() != 4) h.fail("no drain entry, yet held frames re-injected");
  if (h.msgs_of(es, kMark)) h.fail("drain marked without a free entry");
  // An in-order segment while the drain is still owed is scanned whole
  h.packet(es, ef, Seg{5650, 100, 1625, 154});
  h.run(100);
  h.expect_slot_start(es, 6, 5650, kScan, -1, 100, "in order while owed");
  if (h.rij_frames.size() != 4) h.fail("owed drain started without a free entry");

  // One drain ends, and the next good END of the fifth flow starts its owed drain
  h.reinject(8, 0x400, busy_held[0]);
  h.run(50);
  if (h.msgs_of(8, kDrainEnd) != 1) h.fail("first drain ends");
  h.packet(es, ef, Seg{5750, 100, 1630, 154});
  h.run(600);
  h.expect_slot_start(es, 7, 5750, kScan, -1, 100, "good END that starts the owed drain");
  if (h.msgs_of(es, kMark) != 1) h.fail("owed drain marked once");
  if (h.rij_frames.size() != 8) {
    h.fail("owed drain re-injects the four held frames");
  } else {
    for (unsigned k = 0; k < 4; k++)
      if (h.rij_frames[4 + k] != Harness::frame_bytes(e_held[k])) h.fail("owed frames in sequence order");
  }

  // Every entry is taken again. The sixth flow's segment beyond next cannot be
  // held because a held segment starts inside it, and takes fail open past it.
  const unsigned fs = 13, ff = 0x501;
  h.fill(fs, ff);
  Seg f_held{7200, 100, 1700, 154};
  h.packet(fs, ff, Seg{7000, 100, 1705, 154});
  h.packet(fs, ff, f_held);
  h.packet(fs, ff, Seg{7150, 250, 1710, 304});
  h.run(300);
  h.expect_slot_start(fs, 2, 7150, kScan, 150, 100, "gap over a held segment, fail open", true);
  if (h.rij_frames.size() != 8 || h.msgs_of(fs, kMark)) h.fail("overtaken entry drained without a free entry");

  // The owed mark travels in the context through an eviction and a fill
  h.evict(fs, ff);
  h.run(30);
  Bits ctx = h.last_evict;
  if (get(ctx, 1010, 4) == 0) h.fail("evicted context without the owed mark");
  h.fill_context(fs, ff, ctx);

  // A segment beyond next is held beside the owed entry
  Seg f_live{7500, 50, 1715, 104};
  h.packet(fs, ff, f_live);
  h.run(100);
  h.expect_slot_start(fs, 3, 7500, kHold, -1, 0, "hold beside an owed entry");

  // The fifth flow's frames come back behind next and pass unscanned
  for (unsigned k = 0; k < 4; k++) h.reinject(es, ef, e_held[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++) h.expect_slot_start(es, 8 + k, 5200 + 100 * k, kNoscan, -1, 0, "owed frame behind next");
  if (h.msgs_of(es, kDrainEnd) != 1) h.fail("owed drain ends");

  // A retransmission of the sixth flow starts its owed drain, which takes the
  // owed entry alone and leaves the one beyond next held
  h.packet(fs, ff, Seg{7100, 100, 1720, 154});
  h.run(400);
  h.expect_slot_start(fs, 4, 7100, kNoscan, -1, 0, "retransmission while owed");
  if (h.msgs_of(fs, kMark) != 1 || h.rij_frames.size() != 9 || h.rij_frames[8] != Harness::frame_bytes(f_held)) {
    h.fail("owed drain after the fill re-injects the overtaken frame");
  }
  h.reinject(fs, ff, f_held);
  h.run(50);
  h.expect_slot_start(fs, 5, 7200, kNoscan, -1, 0, "overtaken frame behind next");
  if (h.msgs_of(fs, kDrainEnd) != 1) h.fail("partial drain ends");
  if (h.rij_frames.size() != 9) h.fail("the segment beyond next stays held");
  // The gap before it closes, and it drains in its turn
  h.packet(fs, ff, Seg{7400, 100, 1725, 154});
  h.run(400);
  h.expect_slot_start(fs, 6, 7400, kScan, -1, 100, "gap closer after the partial drain");
  if (h.msgs_of(fs, kMark) != 2 || h.rij_frames.size() != 10 || h.rij_frames[9] != Harness::frame_bytes(f_live)) {
    h.fail("held segment drains after the partial drain");
  }

  // Every entry is taken again. The seventh flow owes a drain, and only the
  // hold timeout's FLUSH is left to start it.
  const unsigned gs = 14, gf = 0x502;
  h.fill(gs, gf);
  Seg g_held{9200, 100, 1800, 154};
  h.packet(gs, gf, Seg{9000, 100, 1805, 154});
  h.packet(gs, gf, g_held);
  h.packet(gs, gf, Seg{9150, 250, 1810, 304});
  h.run(200);
  h.flushes.clear();
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != gf) h.fail("flush request for the owing flow");
  unsigned g_passes = h.msgs_of(gs, kPass);
  h.flush(gs, gf);
  h.run(100);
  if (h.msgs_of(gs, kMark) != 0 || h.rij_frames.size() != 10) h.fail("FLUSH without a free entry changes nothing");
  if (h.msgs_of(gs, kPass) != g_passes + 1) h.fail("a FLUSH that changes nothing still sends its PASS");
  h.reinject(fs, ff, f_live);
  h.run(50);
  h.expect_slot_start(fs, 7, 7500, kScan, -1, 50, "held segment scanned at next");
  if (h.msgs_of(fs, kDrainEnd) != 2) h.fail("sixth flow's second drain ends");
  for (int i = 0; i < 3000 && h.flushes.size() < 2; i++) h.tick();
  if (h.flushes.size() != 2) h.fail("flush asked again");
  h.flush(gs, gf);
  h.run(300);
  h.timeout = 0;
  if (h.msgs_of(gs, kMark) != 1 || h.rij_frames.size() != 11 || h.rij_frames[10] != Harness::frame_bytes(g_held)) {
    h.fail("FLUSH starts the owed drain");
  }
  if (h.hold_count[6] != timeouts) h.fail("an owed drain is not a hold timeout");
  h.reinject(gs, gf, g_held);
  h.run(50);
  h.expect_slot_start(gs, 3, 9200, kNoscan, -1, 0, "owed frame after the FLUSH");
  if (h.msgs_of(gs, kDrainEnd) != 1) h.fail("seventh flow's drain ends");

  // The other three drains end
  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x400 + k, busy_held[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++)
    if (h.msgs_of(8 + k, kDrainEnd) != 1) h.fail("busy drain " + std::to_string(k) + " ends");
  std::printf("  [owed] %zu frames re-injected, three owed drains\n", h.rij_frames.size());
}

// A split resend whose nearest held entry lies at next, which happens while
// the flow waits for a drain entry. Pass 1 has nothing to scan, and the frame
// could only be a plain hold, whose drain cannot start, so it is dropped and
// its END asks for the drain. The sender's resend after the held copies is
// scanned from next.
void split_wait_phase(Harness &h) {
  h.fail_mode = 1;
  h.begin_phase(3600);

  std::vector<Seg> busy_held = h.take_drain_entries(0x700, 3400, "split wait");

  const unsigned ws = 12, wf = 0x710;
  h.fill(ws, wf);
  Seg w_one{3200, 100, 3500, 154}, w_two{3300, 50, 3505, 104}, w_resend{3100, 300, 3520, 354};
  h.packet(ws, wf, Seg{3000, 100, 3510, 154});
  h.packet(ws, wf, w_one);
  h.packet(ws, wf, w_two);
  h.packet(ws, wf, Seg{3100, 100, 3515, 154});
  h.run(200);
  h.expect_slot_start(ws, 3, 3100, kScan, 0, 100, "split wait: in order up to the held entry");
  unsigned anomalies = h.evt_count[2], holds = h.hold_count[0], overflows = h.hold_count[1];
  unsigned closed = h.evt_count[5];
  h.packet(ws, wf, w_resend);
  h.run(200);
  h.expect_slot_start(ws, 4, 3100, kDrop, 0, 0, "split wait: entry at next, no drain entry, dropped");
  h.expect_reason(ws, 4, kRsnOoo, "split wait: reason");
  h.expect_flags(ws, 4, false, false, "split wait: drop flags");
  if (h.evt_count[2] != anomalies + 1 || h.hold_count[0] != holds || h.hold_count[1] != overflows + 1 ||
      h.evt_count[5] != closed)
    h.fail("split wait: counted as an anomaly and a hold overflow");
  if (h.rij_frames.size() != 4 || h.msgs_of(ws, kMark)) h.fail("split wait: drained without a free entry");

  // With four entries taken the same resend cannot be held either. It is
  // dropped under fail closed without a fail-mode count, and its END asks for
  // the drain.
  const unsigned vs = 13, vf = 0x711;
  h.fill(vs, vf);
  std::vector<Seg> v_held = {Seg{3200, 50, 3532, 104}, Seg{3250, 50, 3534, 104}, Seg{3300, 50, 3536, 104},
                             Seg{3400, 50, 3538, 104}};
  Seg v_resend{3100, 280, 3542, 334};
  h.packet(vs, vf, Seg{3000, 100, 3530, 154});
  for (auto &sg : v_held) h.packet(vs, vf, sg);
  h.packet(vs, vf, Seg{3100, 100, 3540, 154});
  h.run(200);
  h.expect_slot_start(vs, 5, 3100, kScan, 0, 100, "split wait full: in order up to the held entry");
  anomalies = h.evt_count[2];
  overflows = h.hold_count[1];
  closed = h.evt_count[5];
  h.packet(vs, vf, v_resend);
  h.run(200);
  h.expect_slot_start(vs, 6, 3100, kDrop, 0, 0, "split wait full: dropped");
  if (h.evt_count[2] != anomalies + 1 || h.hold_count[1] != overflows + 1 || h.evt_count[5] != closed)
    h.fail("split wait full: counted as an anomaly and a hold overflow, no fail mode");
  if (h.rij_frames.size() != 4 || h.msgs_of(vs, kMark)) h.fail("split wait full: drained without a free entry");

  // A drain ends, and the sender's next resend is a plain hold whose END
  // starts the drain, with the frame last
  h.reinject(8, 0x700, busy_held[0]);
  h.run(50);
  Seg w_again{3100, 300, 3525, 354};
  holds = h.hold_count[0];
  h.packet(ws, wf, w_again);
  h.run(600);
  h.expect_slot_start(ws, 5, 3100, kHold, 0, 0, "split wait: plain hold once an entry is free");
  h.expect_flags(ws, 5, true, false, "split wait: hold flags");
  if (h.hold_count[0] != holds + 1) h.fail("split wait: plain hold counted");
  h.expect_frames(4, {w_one, w_two, w_again}, "split wait: held entries first, then the frame");
  h.reinject(ws, wf, w_one);
  h.reinject(ws, wf, w_two);
  h.reinject(ws, wf, w_again);
  h.run(100);
  h.expect_slot_start(ws, 6, 3200, kScan, 0, 100, "split wait: first held copy in order");
  h.expect_slot_start(ws, 7, 3300, kScan, 0, 50, "split wait: second held copy in order");
  h.expect_slot_start(ws, 8, 3100, kScan, 250, 50, "split wait: the frame after them", false);
  h.expect_flags(ws, 8, true, false, "split wait: frame flags");
  if (h.msgs_of(ws, kDrainEnd) != 1) h.fail("split wait: drain ends");

  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x700 + k, busy_held[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++)
    if (h.msgs_of(8 + k, kDrainEnd) != 1) h.fail("split wait: busy drain " + std::to_string(k) + " ends");

  // The sender's next resend finds a free entry: dropped again, and its END
  // starts the drain. The held frames come back, and the resend after them
  // is scanned from next.
  size_t v_frames = h.rij_frames.size();
  h.packet(vs, vf, Seg{3100, 280, 3545, 334});
  h.run(600);
  h.expect_slot_start(vs, 7, 3100, kDrop, 0, 0, "split wait full: resend dropped, drain asked for");
  h.expect_frames(v_frames, v_held, "split wait full: the drain");
  for (unsigned k = 0; k < 3; k++) h.reinject(vs, vf, v_held[k]);
  Seg v_last = h.reinject(vs, vf, v_held[3]);
  h.run(100);
  for (unsigned k = 0; k < 3; k++)
    h.expect_slot_start(vs, 8 + k, 3200 + 50 * k, kScan, 0, 50, "split wait full: held copy in order");
  h.expect_slot_start(vs, 11, 3400, kHold, 0, 0, "split wait full: entry beyond the gap held again");
  h.packet(vs, vf, Seg{3100, 280, 3548, 334});
  h.packet(vs, vf, Seg{3380, 20, 3551, 74});
  h.run(400);
  h.expect_slot_start(vs, 12, 3100, kScan, 250, 30, "split wait full: resend scanned from next", false);
  h.expect_slot_start(vs, 13, 3380, kScan, 0, 20, "split wait full: gap closer");
  h.expect_frames(v_frames + 4, {v_last}, "split wait full: last held frame drains");
  h.reinject(vs, vf, v_last);
  h.run(100);
  h.expect_slot_start(vs, 14, 3400, kScan, 0, 50, "split wait full: last held copy in order");
  for (unsigned slot : {ws, vs})
    if (h.msgs_of(slot, kMark) != h.msgs_of(slot, kDrainEnd)) h.fail("split wait: drains of slot " + std::to_string(slot) + " end");
  h.fail_mode = 0;
  std::printf("  [split wait] %zu frames re-injected\n", h.rij_frames.size());
}

// A fail-open segment ends inside a held entry while every drain entry is
// taken. It is scanned to its end, next moves there and the entry is cut to
// its bytes beyond next. Copies of those bytes are dropped until the held copy
// comes back.
void cut_phase(Harness &h) {
  h.fail_mode = 0;
  h.begin_phase(2600);

  std::vector<Seg> busy_held = h.take_drain_entries(0x600, 2400, "cut");

  const unsigned cs = 12, cf = 0x610;
  h.fill(cs, cf);
  std::vector<Seg> held = {Seg{5200, 100, 2500, 154}, Seg{5400, 100, 2505, 154}, Seg{5500, 100, 2510, 154},
                           Seg{5600, 100, 2515, 154}};
  h.packet(cs, cf, Seg{5000, 100, 2520, 154});
  for (auto &s : held) h.packet(cs, cf, s);
  h.packet(cs, cf, Seg{5350, 100, 2525, 154});
  h.run(200);
  h.expect_slot_start(cs, 5, 5350, kScan, 0, 100, "cut: fail open scans over the held run", true);

  // Copies of 5,450 to 5,499 lose to the held copy
  unsigned retrans_before = h.evt_count[1], copies_before = h.hold_count[8];
  h.packet(cs, cf, Seg{5450, 30, 2530, 84});
  h.packet(cs, cf, Seg{5430, 60, 2535, 114});
  h.packet(cs, cf, Seg{5470, 20, 2540, 74});
  h.packet(cs, cf, Seg{5450, 50, 2542, 104});
  h.run(100);
  h.expect_slot_start(cs, 6, 5450, kDrop, 0, 0, "cut: copy inside the entry at next");
  h.expect_slot_start(cs, 7, 5430, kDrop, 0, 0, "cut: copy from inside the entry at next");
  h.expect_slot_start(cs, 8, 5470, kDrop, 0, 0, "cut: copy beyond next inside the entry");
  h.expect_slot_start(cs, 9, 5450, kDrop, 0, 0, "cut: copy ending where the entry ends");
  for (size_t k = 6; k < 10; k++) h.expect_reason(cs, k, kRsnHeldCopy, "cut: copy of held bytes");
  if (h.evt_count[1] != retrans_before + 4 || h.hold_count[8] != copies_before + 4)
    h.fail("cut: copies of held bytes count as retransmissions and held copies");
  if (h.rij_frames.size() != 4 || h.msgs_of(cs, kMark)) h.fail("cut: drained without a free entry");

  // A drain ends, and the next copy's good END starts the owed drain: the
  // owed frame, the one cut at next, then the two beyond
  h.reinject(8, 0x600, busy_held[0]);
  h.run(50);
  h.packet(cs, cf, Seg{5450, 30, 2545, 84});
  h.run(600);
  h.expect_slot_start(cs, 10, 5450, kDrop, 0, 0, "cut: copy whose END starts the drain");
  h.expect_reason(cs, 10, kRsnHeldCopy, "cut: copy whose END starts the drain");
  if (h.msgs_of(cs, kMark) != 1 || h.rij_frames.size() != 8) {
    h.fail("cut: the drain re-injects the four held frames");
  } else {
    for (unsigned k = 0; k < 4; k++)
      if (h.rij_frames[4 + k] != Harness::frame_bytes(held[k])) h.fail("cut: drain order");
  }
  for (auto &s : held) h.reinject(cs, cf, s);
  h.run(100);
  h.expect_slot_start(cs, 11, 5200, kNoscan, 0, 0, "cut: owed frame behind next");
  h.expect_slot_start(cs, 12, 5400, kScan, 50, 50, "cut: held copy scanned from next", false);
  h.expect_slot_start(cs, 13, 5500, kScan, 0, 100, "cut: next held frame in order");
  h.expect_slot_start(cs, 14, 5600, kScan, 0, 100, "cut: last held frame in order");
  if (h.msgs_of(cs, kDrainEnd) != 1) h.fail("cut: drain ends");

  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x600 + k, busy_held[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++)
    if (h.msgs_of(8 + k, kDrainEnd) != 1) h.fail("cut: busy drain " + std::to_string(k) + " ends");
  std::printf("  [cut] %zu frames re-injected\n", h.rij_frames.size());
}

// A hold timeout while the nearest held entry lies at next, left there by a
// gap closer that found every drain entry taken. Under fail open there is no
// gap to skip, so the FLUSH starts a plain drain. Under fail closed the
// entries at next come back in order, and only the frame beyond the gap is
// dropped and counted by TRO_HELD_DROP.
void timeout_next_phase(Harness &h) {
  h.fail_mode = 0;
  h.begin_phase(3200);
  h.flushes.clear();
  auto time_out = [&](unsigned slot, unsigned flow) {
    h.flushes.clear();
    h.timeout = 5;
    h.tick_now += 10;
    for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
    if (h.flushes.size() != 1 || h.flushes[0].first != flow) h.fail("timeout at next: flush request");
    h.flush(slot, flow);
    h.run(300);
    h.timeout = 0;
  };

  std::vector<Seg> busy_held = h.take_drain_entries(0x700, 2800, "timeout at next");

  // Fail open: 9,200 is held and reached, 9,300 held behind it
  const unsigned as = 12, af = 0x710;
  h.fill(as, af);
  Seg a0{9200, 100, 2900, 154}, a1{9300, 100, 2905, 154};
  h.packet(as, af, Seg{9000, 100, 2910, 154});
  h.packet(as, af, a0);
  h.packet(as, af, Seg{9100, 100, 2915, 154});
  h.packet(as, af, a1);
  h.run(200);
  h.expect_slot_start(as, 2, 9100, kScan, -1, 100, "timeout at next: gap closer without a drain entry", false);
  if (h.rij_frames.size() != 4 || h.msgs_of(as, kMark)) h.fail("timeout at next: drained without a free entry");
  h.reinject(8, 0x700, busy_held[0]);
  h.run(50);
  unsigned timeouts = h.hold_count[6];
  time_out(as, af);
  if (h.msgs_of(as, kMark) != 1 || h.rij_frames.size() != 6 || h.rij_frames[4] != Harness::frame_bytes(a0) ||
      h.rij_frames[5] != Harness::frame_bytes(a1)) {
    h.fail("timeout at next: FLUSH re-injects both held frames in order");
  }
  if (h.hold_count[6] != timeouts) h.fail("timeout at next: fail open with nothing to skip is not a timeout");
  unsigned inorder = h.evt_count[0], ooo = h.evt_count[3], open = h.evt_count[4];
  h.reinject(as, af, a0);
  h.reinject(as, af, a1);
  h.run(100);
  h.expect_slot_start(as, 4, 9200, kScan, -1, 100, "timeout at next: held frame at next continues the stream", false);
  h.expect_slot_start(as, 5, 9300, kScan, -1, 100, "timeout at next: contiguous frame after it", false);
  if (h.evt_count[0] != inorder + 2 || h.evt_count[3] != ooo || h.evt_count[4] != open)
    h.fail("timeout at next: both frames count in order");
  if (h.msgs_of(as, kDrainEnd) != 1) h.fail("timeout at next: plain drain ends");

  // Take the freed drain entry again
  h.packet(8, 0x700, Seg{1400, 100, 2950, 154});
  h.packet(8, 0x700, Seg{1300, 100, 2955, 154});
  h.run(300);
  if (h.rij_frames.size() != 7) h.fail("timeout at next: four drains under way again");

  // Fail closed: 3,600 reached, 3,700 behind it and 3,900 beyond a gap
  h.fail_mode = 1;
  const unsigned bs = 13, bf = 0x711;
  h.fill(bs, bf);
  Seg b0{3600, 100, 3000, 154}, b1{3700, 100, 3005, 154}, b2{3900, 100, 3010, 154};
  h.packet(bs, bf, Seg{3400, 100, 3015, 154});
  h.packet(bs, bf, b0);
  h.packet(bs, bf, b1);
  h.packet(bs, bf, b2);
  h.packet(bs, bf, Seg{3500, 100, 3020, 154});
  h.run(200);
  h.expect_slot_start(bs, 4, 3500, kScan, -1, 100, "timeout at next, fail closed: gap closer without a drain entry", false);
  h.reinject(8, 0x700, Seg{1400, 100, 2950, 154});
  h.run(50);
  unsigned dropped = h.hold_count[7];
  time_out(bs, bf);
  if (h.msgs_of(bs, kMark) != 1 || h.rij_frames.size() != 10) h.fail("timeout at next, fail closed: three frames");
  h.reinject(bs, bf, b0);
  h.reinject(bs, bf, b1);
  h.reinject(bs, bf, b2);
  h.run(100);
  h.expect_slot_start(bs, 5, 3600, kScan, -1, 100, "timeout at next, fail closed: held frame at next", false);
  h.expect_slot_start(bs, 6, 3700, kScan, -1, 100, "timeout at next, fail closed: contiguous frame", false);
  h.expect_slot_start(bs, 7, 3900, kDrop, -1, 0, "timeout at next, fail closed: frame beyond the gap", false);
  if (h.hold_count[7] != dropped + 1)
    h.fail("timeout at next, fail closed: one held frame dropped, counted " +
           std::to_string(h.hold_count[7] - dropped));
  h.fail_mode = 0;

  // A fail-open jump of 64 KiB or more while every drain entry is taken marks
  // every held entry owed, so a later segment whose 16-bit offset matches an
  // entry is not taken for a copy of it
  h.packet(8, 0x700, Seg{1600, 100, 3350, 154});
  h.packet(8, 0x700, Seg{1500, 100, 3355, 154});
  h.run(300);
  if (h.rij_frames.size() != 11) h.fail("jump: four drains under way again");
  const unsigned cs = 14, cf = 0x712;
  h.fill(cs, cf);
  Seg c0{30100, 100, 3360, 154}, c1{95636, 100, 3365, 154};
  unsigned overflows = h.hold_count[1];
  h.packet(cs, cf, Seg{20000, 100, 3370, 154});
  h.packet(cs, cf, c0);
  h.packet(cs, cf, Seg{90100, 100, 3375, 154});
  h.packet(cs, cf, c1);
  h.run(300);
  h.expect_slot_start(cs, 2, 90100, kScan, -1, 100, "jump: fail open 70,000 bytes beyond next", true);
  h.expect_slot_start(cs, 3, 95636, kHold, -1, 0, "jump: segment at the owed entry's 16-bit offset is held", false);
  if (h.hold_count[1] != overflows + 1) h.fail("jump: counted as a hold overflow");
  if (h.rij_frames.size() != 11 || h.msgs_of(cs, kMark)) h.fail("jump: drained without a free entry");
  h.reinject(8, 0x700, Seg{1600, 100, 3350, 154});
  h.run(50);
  h.packet(cs, cf, Seg{90200, 5436, 3380, 5490});
  h.run(600);
  h.expect_slot_start(cs, 4, 90200, kScan, -1, 5436, "jump: gap closer up to the held segment", false);
  if (h.msgs_of(cs, kMark) != 1 || h.rij_frames.size() != 13 || h.rij_frames[11] != Harness::frame_bytes(c0) ||
      h.rij_frames[12] != Harness::frame_bytes(c1)) {
    h.fail("jump: drain sends the owed frame, then the held one");
  }
  h.reinject(cs, cf, c0);
  h.reinject(cs, cf, c1);
  h.run(100);
  h.expect_slot_start(cs, 5, 30100, kNoscan, -1, 0, "jump: owed frame behind next", false);
  h.expect_slot_start(cs, 6, 95636, kScan, -1, 100, "jump: held frame at next", false);
  if (h.msgs_of(cs, kDrainEnd) != 1) h.fail("jump: drain ends");

  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x700 + k, busy_held[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++)
    if (h.msgs_of(8 + k, kDrainEnd) != (k == 0 ? 3u : 1u))
      h.fail("timeout at next: busy drain " + std::to_string(k) + " ends");
  std::printf("  [timeout at next] %zu frames re-injected\n", h.rij_frames.size());
}

// A drain of the owed entries alone keeps the held-flow index for the others,
// with its table entry and first-hold tick. A segment deferred behind that
// drain is held under the kept index, in the entry the owed frame left, and the
// hold timeout still counts from the first hold.
void partial_phase(Harness &h) {
  h.fail_mode = 0;
  h.begin_phase(3600);
  h.flushes.clear();

  std::vector<Seg> busy_held = h.take_drain_entries(0x800, 3400, "partial");

  // 11,200 is overtaken and owed, 11,500 stays held beside it
  const unsigned ds = 15, df = 0x810;
  h.fill(ds, df);
  uint16_t first_tick = h.tick_now;
  Seg d_owed{11200, 100, 3500, 154}, d_live{11500, 50, 3505, 104}, d_new{11600, 50, 3510, 104};
  h.packet(ds, df, Seg{11000, 100, 3515, 154});
  h.packet(ds, df, d_owed);
  h.packet(ds, df, Seg{11150, 250, 3520, 304});
  h.packet(ds, df, d_live);
  h.run(200);
  h.expect_slot_start(ds, 3, 11500, kHold, -1, 0, "partial: hold beside the owed entry");

  // A retransmission starts the owed drain alone, and 11,600 waits behind it
  h.reinject(8, 0x800, busy_held[0]);
  h.run(50);
  h.tick_now = first_tick + 4;
  h.packet(ds, df, Seg{11100, 100, 3525, 154});
  h.packet(ds, df, d_new);
  h.run(400);
  if (h.msgs_of(ds, kMark) != 1 || h.rij_frames.size() != 5 || h.rij_frames[4] != Harness::frame_bytes(d_owed))
    h.fail("partial: the owed frame alone is re-injected");
  h.reinject(ds, df, d_owed);
  h.run(200);
  h.expect_slot_start(ds, 5, 11200, kNoscan, -1, 0, "partial: owed frame behind next");
  h.expect_slot_start(ds, 6, 11600, kHold, -1, 0, "partial: deferred segment held under the kept index");
  if (h.msgs_of(ds, kDrainEnd) != 1) h.fail("partial: owed drain ends");

  // The timeout counts from the first hold
  h.timeout = 5;
  h.tick_now = first_tick + 6;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != df) h.fail("partial: timeout from the first hold");
  h.flush(ds, df);
  h.run(400);
  h.timeout = 0;
  if (h.msgs_of(ds, kMark) != 2 || h.rij_frames.size() != 7 || h.rij_frames[5] != Harness::frame_bytes(d_live) ||
      h.rij_frames[6] != Harness::frame_bytes(d_new)) {
    h.fail("partial: the timeout drains both held frames with their own bytes");
  }
  h.reinject(ds, df, d_live);
  h.reinject(ds, df, d_new);
  h.run(100);
  h.expect_slot_start(ds, 7, 11500, kScan, -1, 50, "partial: first frame after the skipped gap");
  h.expect_slot_start(ds, 8, 11600, kScan, -1, 50, "partial: second frame beyond next takes fail open");
  if (h.msgs_of(ds, kDrainEnd) != 2) h.fail("partial: timeout drain ends");

  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x800 + k, busy_held[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++)
    if (h.msgs_of(8 + k, kDrainEnd) != 1) h.fail("partial: busy drain " + std::to_string(k) + " ends");
  std::printf("  [partial] %zu frames re-injected\n", h.rij_frames.size());
}

// A hold timeout of a frame held again while its drain still runs. The FLUSH
// changes nothing until that drain has ended, because frames of the running
// job lie beyond the re-held one and would move next past it.
void flush_running_phase(Harness &h) {
  h.fail_mode = 0;
  h.begin_phase(3900);
  h.flushes.clear();

  const unsigned es = 7, ef = 0x900;
  h.fill(es, ef);
  Seg e1{13200, 100, 3800, 154}, e2{13400, 100, 3805, 154}, e3{13600, 100, 3810, 154};
  h.packet(es, ef, Seg{13000, 100, 3815, 154});
  h.packet(es, ef, e1);
  h.packet(es, ef, e2);
  h.packet(es, ef, e3);
  h.packet(es, ef, Seg{13100, 100, 3820, 154});
  h.run(400);
  if (h.msgs_of(es, kMark) != 1 || h.rij_frames.size() != 3) h.fail("flush running: drain of three frames");

  // 13,400 is held again while 13,600 is still to come, and times out
  h.reinject(es, ef, e1);
  Seg e2_again = h.reinject(es, ef, e2);
  h.run(100);
  h.expect_slot_start(es, 5, 13200, kScan, 0, 100, "flush running: first frame at next");
  h.expect_slot_start(es, 6, 13400, kHold, 0, 0, "flush running: frame beyond next held again");
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != ef) h.fail("flush running: flush request");
  h.flush(es, ef);
  h.run(300);
  if (h.rij_frames.size() != 3) h.fail("flush running: the FLUSH changes nothing while the drain runs");

  // The last frame is held again too, the drain ends, and the next FLUSH
  // releases both held frames
  Seg e3_again = h.reinject(es, ef, e3);
  h.run(100);
  h.expect_slot_start(es, 7, 13600, kHold, 0, 0, "flush running: last frame held again");
  if (h.msgs_of(es, kDrainEnd) != 1) h.fail("flush running: drain ends");
  for (int i = 0; i < 3000 && h.flushes.size() < 2; i++) h.tick();
  if (h.flushes.size() != 2 || h.flushes[1].first != ef) h.fail("flush running: flush asked again");
  h.flush(es, ef);
  h.run(300);
  h.timeout = 0;
  if (h.rij_frames.size() != 5 || h.rij_frames[3] != Harness::frame_bytes(e2_again) ||
      h.rij_frames[4] != Harness::frame_bytes(e3_again)) {
    h.fail("flush running: timeout drain of both held frames");
  }
  h.reinject(es, ef, e2);
  h.reinject(es, ef, e3);
  h.run(100);
  h.expect_slot_start(es, 8, 13400, kScan, 0, 100, "flush running: nearest frame scanned after the skip");
  h.expect_slot_start(es, 9, 13600, kScan, 0, 100, "flush running: next frame beyond the gap");
  if (h.msgs_of(es, kDrainEnd) != 2) h.fail("flush running: timeout drain ends");
  std::printf("  [flush running] %zu frames re-injected\n", h.rij_frames.size());
}

// First copy wins against held entries that lie inside a later copy, that a
// fail-open segment starts inside, or that a later hold would overlap
void overtake_phase(Harness &h) {
  h.begin_phase(600);

  // Split resend over one held entry, fail closed. Pass 1 scans 600 to 649
  // and holds the frame for 700 to 749. The drain sends 650 to 699 and then
  // the frame, whose copy is scanned for 700 to 749.
  h.fail_mode = 1;
  const unsigned as = 0, af = 0xA00;
  h.fill(as, af);
  Seg a_held{650, 50, 100, 104}, a_resend{600, 150, 110, 204};
  h.packet(as, af, Seg{500, 100, 105, 154});
  h.packet(as, af, a_held);
  h.run(100);
  unsigned closed = h.evt_count[5], anomalies = h.evt_count[2], overflows = h.hold_count[1];
  unsigned holds = h.hold_count[0], inorder = h.evt_count[0];
  h.packet(as, af, a_resend);
  h.run(400);
  h.expect_slot_start(as, 2, 600, kScan, 0, 50, "split: pass 1 scans up to the held entry", false);
  h.expect_flags(as, 2, true, true, "split: pass 1 flags");
  if (h.evt_count[5] != closed || h.evt_count[2] != anomalies + 1 || h.evt_count[0] != inorder)
    h.fail("split: pass 1 counts an anomaly, no fail mode and not in order");
  if (h.hold_count[0] != holds + 1 || h.hold_count[1] != overflows) h.fail("split: pass 1 counts a hold");
  h.expect_frames(0, {a_held, a_resend}, "split: held copy first, then the frame");
  h.reinject(as, af, a_held);
  h.reinject(as, af, a_resend);
  h.packet(as, af, Seg{750, 50, 120, 104});
  h.run(100);
  h.expect_slot_start(as, 3, 650, kScan, 0, 50, "split: held copy scanned in order", false);
  h.expect_slot_start(as, 4, 600, kScan, 100, 50, "split: pass 2 scans after the held copy", false);
  h.expect_flags(as, 4, true, false, "split: pass 2 flags");
  h.expect_slot_start(as, 5, 750, kScan, 0, 50, "split: stream goes on after it");
  if (h.hold_count[0] != holds + 1) h.fail("split: pass 2 is not held");

  // Fail open, over two held entries. Each pass peels one entry off.
  h.fail_mode = 0;
  const unsigned bs = 1, bf = 0xA01;
  h.fill(bs, bf);
  Seg b_one{650, 50, 130, 104}, b_two{750, 50, 135, 104}, b_resend{600, 250, 145, 304};
  h.packet(bs, bf, Seg{500, 100, 140, 154});
  h.packet(bs, bf, b_one);
  h.packet(bs, bf, b_two);
  h.run(100);
  unsigned open = h.evt_count[4];
  h.packet(bs, bf, b_resend);
  h.run(400);
  h.expect_slot_start(bs, 3, 600, kScan, 0, 50, "split open: pass 1", false);
  h.expect_flags(bs, 3, true, true, "split open: pass 1 flags");
  if (h.evt_count[4] != open) h.fail("split open: no fail-open outcome");
  h.expect_frames(2, {b_one, b_two, b_resend}, "split open: first drain");
  h.reinject(bs, bf, b_one);
  Seg b_two_again = h.reinject(bs, bf, b_two);
  Seg b_resend_again = h.reinject(bs, bf, b_resend);
  h.run(400);
  h.expect_slot_start(bs, 4, 650, kScan, 0, 50, "split open: first held copy in order");
  h.expect_slot_start(bs, 5, 750, kHold, 0, 0, "split open: second held copy held again");
  h.expect_slot_start(bs, 6, 600, kScan, 100, 50, "split open: pass 2 splits again", false);
  h.expect_flags(bs, 6, true, true, "split open: pass 2 flags");
  h.expect_frames(5, {b_two_again, b_resend_again}, "split open: second drain");
  h.reinject(bs, bf, b_two_again);
  h.reinject(bs, bf, b_resend_again);
  h.packet(bs, bf, Seg{850, 50, 150, 104});
  h.run(100);
  h.expect_slot_start(bs, 7, 750, kScan, 0, 50, "split open: second held copy in order");
  h.expect_slot_start(bs, 8, 600, kScan, 200, 50, "split open: pass 3 scans the rest", false);
  h.expect_flags(bs, 8, true, false, "split open: pass 3 flags");
  h.expect_slot_start(bs, 9, 850, kScan, 0, 50, "split open: stream goes on");
  if (h.msgs_of(bs, kMark) != 1) h.fail("split open: pass 2 extends the running drain");
  if (h.evt_count[4] != open) h.fail("split open: no fail-open outcome at any pass");

  // Fail closed, one held entry before a run that reaches past the resend.
  // The frame keeps 700 to 799 and comes back after the run, which is held
  // again. Its copy stops at the run and is held behind it (a tail hold), and
  // its last copy lies behind next.
  h.fail_mode = 1;
  const unsigned es = 3, ef = 0xA03;
  h.fill(es, ef);
  Seg e_one{650, 50, 160, 104}, e_run{800, 100, 165, 154}, e_resend{600, 250, 170, 304};
  h.packet(es, ef, Seg{500, 100, 175, 154});
  h.packet(es, ef, e_one);
  h.packet(es, ef, e_run);
  size_t e_frames = h.rij_frames.size();
  h.packet(es, ef, e_resend);
  h.run(400);
  h.expect_slot_start(es, 3, 600, kScan, 0, 50, "split run: pass 1");
  h.expect_flags(es, 3, true, true, "split run: pass 1 flags");
  h.expect_frames(e_frames, {e_one, e_run, e_resend}, "split run: the frame comes back last");
  h.reinject(es, ef, e_one);
  Seg e_run_again = h.reinject(es, ef, e_run);
  Seg e_resend_again = h.reinject(es, ef, e_resend);
  h.run(400);
  h.expect_slot_start(es, 4, 650, kScan, 0, 50, "split run: held copy in order");
  h.expect_slot_start(es, 5, 800, kHold, 0, 0, "split run: run held again");
  h.expect_slot_start(es, 6, 600, kScan, 100, 100, "split run: pass 2 stops at the run", false);
  h.expect_flags(es, 6, true, true, "split run: pass 2 is a tail hold");
  h.expect_frames(e_frames + 3, {e_run_again, e_resend_again}, "split run: run drains, then the frame");
  h.reinject(es, ef, e_run_again);
  h.reinject(es, ef, e_resend_again);
  h.run(100);
  h.expect_slot_start(es, 7, 800, kScan, 0, 100, "split run: run scanned whole in order");
  h.expect_slot_start(es, 8, 600, kNoscan, 0, 0, "split run: last copy behind next");
  if (h.msgs_of(es, kMark) != 1) h.fail("split run: pass 2 extends the running drain");

  // Four entries taken: the resend cannot be held, and it wins under either
  // mode. It is scanned whole, counts a hold overflow and no fail mode, and
  // the held entry it covers comes back behind next.
  for (int mode = 1; mode >= 0; mode--) {
    h.fail_mode = uint16_t(mode);
    const unsigned fs = mode ? 4 : 6, ff = 0xA04 + (mode ? 0 : 2);
    unsigned base = mode ? 180 : 300;
    h.fill(fs, ff);
    std::vector<Seg> full = {Seg{650, 50, base, 104}, Seg{800, 50, base + 2, 104}, Seg{850, 50, base + 4, 104},
                             Seg{900, 50, base + 6, 104}};
    h.packet(fs, ff, Seg{500, 100, base + 8, 154});
    for (auto &sg : full) h.packet(fs, ff, sg);
    h.run(100);
    closed = h.evt_count[5];
    open = h.evt_count[4];
    anomalies = h.evt_count[2];
    overflows = h.hold_count[1];
    holds = h.hold_count[0];
    size_t f_frames = h.rij_frames.size();
    h.packet(fs, ff, Seg{600, 150, base + 10, 204});
    h.run(400);
    h.expect_slot_start(fs, 5, 600, kScan, 0, 150, "split full: the frame wins", false);
    h.expect_flags(fs, 5, true, false, "split full: flags");
    if (h.evt_count[5] != closed || h.evt_count[4] != open) h.fail("split full: no fail mode");
    if (h.evt_count[2] != anomalies + 1 || h.hold_count[1] != overflows + 1 || h.hold_count[0] != holds)
      h.fail("split full: counted as an anomaly and a hold overflow");
    h.expect_frames(f_frames, full, "split full: every held frame drains");
    h.reinject(fs, ff, full[0]);
    std::vector<Seg> again;
    for (unsigned k = 1; k < 4; k++) again.push_back(h.reinject(fs, ff, full[k]));
    h.run(200);
    h.expect_slot_start(fs, 6, 650, kNoscan, 0, 0, "split full: covered held copy behind next");
    for (unsigned k = 0; k < 3; k++) h.expect_slot_start(fs, 7 + k, 800 + 50 * k, kHold, 0, 0, "split full: held again");
    h.packet(fs, ff, Seg{750, 50, base + 14, 104});
    h.run(400);
    h.expect_frames(f_frames + 4, again, "split full: the rest drains in order");
    for (auto &sg : again) h.reinject(fs, ff, sg);
    h.run(100);
    for (unsigned k = 0; k < 3; k++)
      h.expect_slot_start(fs, 11 + k, 800 + 50 * k, kScan, 0, 50, "split full: held again and scanned");
  }

  // A fifth segment under fail open that starts inside a held entry is
  // scanned from the end of that entry
  const unsigned cs = 2, cf = 0xA02;
  h.fill(cs, cf);
  std::vector<Seg> c_held = {Seg{5200, 100, 200, 154}, Seg{5400, 100, 205, 154}, Seg{5500, 100, 210, 154},
                             Seg{5600, 100, 215, 154}};
  h.packet(cs, cf, Seg{5000, 100, 220, 154});
  for (auto &sg : c_held) h.packet(cs, cf, sg);
  size_t c_frames = h.rij_frames.size();
  h.packet(cs, cf, Seg{5250, 100, 225, 154});
  h.run(400);
  h.expect_slot_start(cs, 5, 5250, kScan, 50, 50, "start inside: fail open scans after the held entry", true);
  if (h.rij_frames.size() != c_frames + 4) h.fail("start inside: fail open drains the four held frames");
  h.reinject(cs, cf, c_held[0]);
  std::vector<Seg> c_again;
  for (unsigned k = 1; k < 4; k++) c_again.push_back(h.reinject(cs, cf, c_held[k]));
  h.run(100);
  h.expect_slot_start(cs, 6, 5200, kNoscan, 0, 0, "start inside: first copy behind next");
  h.packet(cs, cf, Seg{5350, 50, 230, 104});
  h.run(400);
  for (auto &sg : c_again) h.reinject(cs, cf, sg);
  h.run(100);
  h.expect_slot_start(cs, 10, 5350, kScan, 0, 50, "start inside: gap closer");
  for (unsigned k = 0; k < 3; k++)
    h.expect_slot_start(cs, 11 + k, 5400 + 100 * k, kScan, 0, 100, "start inside: held again and scanned");

  // A segment that a held entry starts inside is not held. One that starts
  // inside a held entry keeps only its bytes beyond it.
  h.fail_mode = 1;
  const unsigned ds = 5, df = 0xA05;
  h.fill(ds, df);
  Seg d_held{5400, 100, 240, 154}, d_later{5450, 100, 245, 154};
  h.packet(ds, df, Seg{5000, 100, 250, 154});
  h.packet(ds, df, d_held);
  overflows = h.hold_count[1];
  h.packet(ds, df, Seg{5250, 200, 255, 254});
  h.packet(ds, df, d_later);
  h.run(200);
  h.expect_slot_start(ds, 2, 5250, kDrop, 0, 0, "overlap hold: ends inside a held entry, not held");
  h.expect_slot_start(ds, 3, 5450, kHold, 0, 0, "overlap hold: starts inside a held entry, held");
  if (h.hold_count[1] != overflows + 1) h.fail("overlap hold: refused hold counted as an overflow");
  h.evict(ds, df);
  h.run(30);
  {
    bool trimmed = false;
    for (unsigned k = 0; k < 4; k++) {
      uint32_t entry = uint32_t(get(h.last_evict, 662 + 30 * k, 30));
      trimmed |= entry == ((50u << 16) | 500u);
    }
    if (!trimmed) h.fail("overlap hold: entry keeps only the bytes beyond the held one");
  }
  h.fill_context(ds, df, h.last_evict);
  size_t frames = h.rij_frames.size();
  h.packet(ds, df, Seg{5100, 300, 260, 354});
  h.run(400);
  if (h.rij_frames.size() != frames + 2 || h.rij_frames[frames] != Harness::frame_bytes(d_held) ||
      h.rij_frames[frames + 1] != Harness::frame_bytes(d_later)) {
    h.fail("overlap hold: first copy drains first");
  }
  h.reinject(ds, df, d_held);
  h.reinject(ds, df, d_later);
  h.run(100);
  h.expect_slot_start(ds, 5, 5400, kScan, 0, 100, "overlap hold: first copy scanned");
  h.expect_slot_start(ds, 6, 5450, kScan, 50, 50, "overlap hold: later copy trimmed at next");
  h.fail_mode = 0;
  for (unsigned slot : {as, bs, cs, ds, es, 4u, 6u})
    if (h.msgs_of(slot, kMark) != h.msgs_of(slot, kDrainEnd)) h.fail("overtake: drain of slot " + std::to_string(slot) + " ends");
  std::printf("  [overtake] %zu frames re-injected\n", h.rij_frames.size());
}

// A flow that holds a segment is gone (FLW_NONE), or its flow index names a
// new flow that holds under another index. The hold-timeout FLUSH then clears
// the stale table entry and returns the index, and takes no fail mode.
void gone_phase(Harness &h) {
  constexpr int kFlwNone = 5;
  h.fail_mode = 0;
  h.begin_phase(900);
  h.flushes.clear();
  unsigned timeouts = h.hold_count[6];

  // Gone: the flow leaves by its EVICT and mw_flw no longer finds it
  const unsigned gs = 6, gf = 0xB00;
  h.fill(gs, gf);
  h.packet(gs, gf, Seg{1000, 100, 700, 154});
  h.packet(gs, gf, Seg{1200, 100, 705, 154});
  h.run(200);
  h.evict(gs, gf);
  h.run(30);
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  auto answer_none = [&](unsigned flow) {
    Rec fl;
    fl.type = kFlush;
    fl.slot = 0;
    fl.flow = flow;
    put(fl.data, kStFlwStat, 3, kFlwNone);
    h.send({fl});
  };
  if (h.flushes.size() != 1 || h.flushes[0].first != gf) h.fail("gone: flush request");
  answer_none(gf);
  for (int i = 0; i < 3000 && h.flushes.size() < 2; i++) h.tick();
  if (h.flushes.size() != 2 || h.flushes[1].first != gf) h.fail("gone: asked again after one FLW_NONE");
  answer_none(gf);
  h.run(300);
  if (h.flushes.size() != 2) h.fail("gone: the scan asks again for a flow that is gone");
  if (h.msgs_of(0, kMark) || h.msgs_of(gs, kMark) || !h.rij_frames.empty()) h.fail("gone: nothing drains");
  if (h.hold_count[6] != timeouts) h.fail("gone: no timeout counted");
  h.timeout = 0;

  // A FLW_NONE that a DRAM error gave: the flow is found at the next FLUSH and
  // times out as usual, so its held frame still comes back
  const unsigned ks = 10, kf = 0xB04;
  h.fill(ks, kf);
  Seg k_held{1200, 100, 755, 154};
  h.packet(ks, kf, Seg{1000, 100, 750, 154});
  h.packet(ks, kf, k_held);
  h.run(200);
  h.flushes.clear();
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != kf) h.fail("read error: flush request");
  answer_none(kf);
  for (int i = 0; i < 3000 && h.flushes.size() < 2; i++) h.tick();
  if (h.flushes.size() != 2 || h.flushes[1].first != kf) h.fail("read error: asked again");
  h.flush(ks, kf);
  h.run(300);
  h.timeout = 0;
  if (h.msgs_of(ks, kMark) != 1 || h.rij_frames.size() != 1 || h.rij_frames[0] != Harness::frame_bytes(k_held))
    h.fail("read error: the held frame comes back at the timeout");
  if (h.hold_count[6] != timeouts + 1) h.fail("read error: one timeout counted");
  h.reinject(ks, kf, k_held);
  h.run(100);
  h.expect_slot_start(ks, 2, 1200, kScan, 0, 100, "read error: held frame scanned after the skip", true);
  timeouts = h.hold_count[6];
  h.rij_frames.clear();

  // Reused: a new flow under the same flow index holds under a fresh index
  const unsigned rs = 6, rf = 0xB02;
  h.fill(rs, rf);
  h.packet(rs, rf, Seg{3000, 100, 710, 154});
  h.packet(rs, rf, Seg{3200, 100, 715, 154});
  h.run(200);
  h.evict(rs, rf);
  h.run(30);
  h.tick_now += 10;
  h.fill(rs, rf);
  Seg r_held{8200, 100, 725, 154};
  h.packet(rs, rf, Seg{8000, 100, 720, 154});
  h.packet(rs, rf, r_held);
  h.run(200);
  h.expect_slot_start(rs, 5, 8200, kHold, 0, 0, "reused: the new flow holds");
  h.flushes.clear();
  h.timeout = 5;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != rf) h.fail("reused: flush request for the old entry");
  h.flush(rs, rf);
  h.run(300);
  if (h.msgs_of(rs, kMark) || !h.rij_frames.empty()) h.fail("reused: the new flow takes no fail mode early");
  if (h.hold_count[6] != timeouts) h.fail("reused: no timeout counted");
  if (h.flushes.size() != 1) h.fail("reused: the old entry is asked for once");
  h.timeout = 0;

  // Both stale indices are back in the pool
  const unsigned qs = 9, qf = 0xB03;
  h.fill(qs, qf);
  Seg q_held{1200, 100, 735, 154};
  h.packet(qs, qf, Seg{1000, 100, 730, 154});
  h.packet(qs, qf, q_held);
  h.run(200);
  h.expect_slot_start(qs, 1, 1200, kHold, 0, 0, "gone: a returned index is given out again");
  h.packet(rs, rf, Seg{8100, 100, 740, 154});
  h.packet(qs, qf, Seg{1100, 100, 745, 154});
  h.run(500);
  if (h.rij_frames.size() != 2) h.fail("gone: both holds drain");
  h.reinject(rs, rf, r_held);
  h.reinject(qs, qf, q_held);
  h.run(100);
  h.expect_slot_start(rs, 7, 8200, kScan, 0, 100, "reused: held segment scanned in order");
  h.expect_slot_start(qs, 3, 1200, kScan, 0, 100, "gone: held segment scanned in order");
  std::printf("  [gone] %zu frames re-injected\n", h.rij_frames.size());
}

// A flow whose held bytes start at next waits for a drain entry: a segment
// that cannot be held is dropped for the sender to resend instead of skipping
// the held bytes, and its resend starts the drain once an entry is free
void wait_phase(Harness &h) {
  h.fail_mode = 0;
  h.begin_phase(1300);

  std::vector<Seg> busy_held = h.take_drain_entries(0xC00, 1000, "wait");

  const unsigned ws = 12, wf = 0xC10;
  h.fill(ws, wf);
  std::vector<Seg> held = {Seg{5200, 100, 1100, 154}, Seg{5300, 100, 1105, 154}, Seg{5400, 100, 1110, 154},
                           Seg{5500, 100, 1115, 154}};
  h.packet(ws, wf, Seg{5000, 100, 1120, 154});
  h.packet(ws, wf, held[0]);
  h.packet(ws, wf, Seg{5100, 100, 1125, 154});
  for (unsigned k = 1; k < 4; k++) h.packet(ws, wf, held[k]);
  unsigned open = h.evt_count[4], overflows = h.hold_count[1];
  Seg fifth{5600, 100, 1130, 154};
  h.packet(ws, wf, fifth);
  h.run(200);
  h.expect_slot_start(ws, 2, 5100, kScan, 0, 100, "wait: in order up to the held entry");
  h.expect_slot_start(ws, 6, 5600, kDrop, 0, 0, "wait: fifth segment dropped, held bytes at next");
  if (h.evt_count[4] != open) h.fail("wait: no fail-open outcome");
  if (h.hold_count[1] != overflows + 1) h.fail("wait: counted as a hold overflow");
  if (h.rij_frames.size() != 4 || h.msgs_of(ws, kMark)) h.fail("wait: no drain without a free entry");

  // A drain entry is freed, and the sender's resend starts the drain
  h.reinject(8, 0xC00, busy_held[0]);
  h.run(50);
  Seg resend = fifth;
  resend.handle = 1135;
  h.packet(ws, wf, resend);
  h.run(600);
  h.expect_slot_start(ws, 7, 5600, kDrop, 0, 0, "wait: resend whose END starts the drain");
  if (h.msgs_of(ws, kMark) != 1 || h.rij_frames.size() != 8) {
    h.fail("wait: the four held frames drain");
  } else {
    for (unsigned k = 0; k < 4; k++)
      if (h.rij_frames[4 + k] != Harness::frame_bytes(held[k])) h.fail("wait: drain order");
  }
  for (auto &sg : held) h.reinject(ws, wf, sg);
  h.run(100);
  for (unsigned k = 0; k < 4; k++)
    h.expect_slot_start(ws, 8 + k, 5200 + 100 * k, kScan, 0, 100, "wait: held bytes scanned in order", false);
  resend.handle = 1140;
  h.packet(ws, wf, resend);
  h.run(100);
  h.expect_slot_start(ws, 12, 5600, kScan, 0, 100, "wait: second resend scanned in order", false);
  if (h.msgs_of(ws, kDrainEnd) != 1) h.fail("wait: drain ends");

  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0xC00 + k, busy_held[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++)
    if (h.msgs_of(8 + k, kDrainEnd) != 1) h.fail("wait: busy drain " + std::to_string(k) + " ends");
  std::printf("  [wait] %zu frames re-injected\n", h.rij_frames.size());
}

// Event counters before a step, and the change each is expected to show
struct Counts {
  unsigned evt[8], hold[9];
};

Counts counts_of(const Harness &h) {
  Counts c;
  for (int i = 0; i < 8; i++) c.evt[i] = h.evt_count[i];
  for (int i = 0; i < 9; i++) c.hold[i] = h.hold_count[i];
  return c;
}

// Deltas by counter: in order, retrans, anomaly, out of order, fail open,
// fail closed, RST; held, overflow, held drop, held copy. Re-injection, defer
// and drain counts are checked by the caller.
void expect_counts(Harness &h, const Counts &before, std::array<int, 7> evt, std::array<int, 4> hold,
                   const char *what) {
  static const int kHoldBits[4] = {0, 1, 7, 8};
  std::string bad;
  for (int i = 0; i < 7; i++)
    if (int(h.evt_count[i] - before.evt[i]) != evt[i]) bad += " evt" + std::to_string(i);
  for (int i = 0; i < 4; i++) {
    int b = kHoldBits[i];
    if (int(h.hold_count[b] - before.hold[b]) != hold[i]) bad += " hold_evt" + std::to_string(b);
  }
  if (!bad.empty()) h.fail(std::string(what) + ": counts differ at" + bad);
}

// Copies of held bytes and frames over a held run. A copy that lies wholly in
// held entries is dropped, and one at next asks for the drain. A frame whose
// new bytes end in a held run is scanned up to it and held behind it (a tail
// hold), but only when its drain can start at its END. Otherwise it waits
// like a gap, and with no free entry position it takes the fail mode, which
// under fail open scans on to the frame's end.
void copy_phase(Harness &h) {
  h.fail_mode = 0;
  h.begin_phase(100);

  // Beyond next: copies inside one entry and inside two joined entries are
  // dropped, change nothing and start no drain
  const unsigned as = 0, af = 0xB00;
  h.fill(as, af);
  Seg a_held{1030, 60, 3700, 114}, a_joined{1090, 30, 3705, 84};
  h.packet(as, af, Seg{900, 100, 3710, 154});
  h.packet(as, af, a_held);
  h.packet(as, af, a_joined);
  h.run(100);
  Counts c = counts_of(h);
  h.packet(as, af, Seg{1030, 60, 3715, 114});
  h.packet(as, af, Seg{1040, 20, 3720, 74});
  h.packet(as, af, Seg{1060, 50, 3725, 104});
  Seg a_rst{1050, 10, 3730, 64};
  a_rst.flags = 4;
  h.packet(as, af, a_rst);
  h.run(200);
  for (size_t k = 3; k < 7; k++) {
    h.expect_slot_start(as, k, h.starts_of(as).size() > k ? h.starts_of(as)[k].seq : 0, kDrop, 0, 0,
                        "copy beyond next: dropped");
    h.expect_reason(as, k, kRsnHeldCopy, "copy beyond next: reason");
  }
  expect_counts(h, c, {0, 4, 0, 0, 0, 0, 1}, {0, 0, 0, 4}, "copy beyond next");
  if (h.rij_frames.size() != 0 || h.msgs_of(as, kMark)) h.fail("copy beyond next: no drain");
  h.packet(as, af, Seg{1000, 30, 3735, 84});
  h.run(400);
  h.expect_slot_start(as, 7, 1000, kScan, 0, 30, "copy beyond next: next unchanged, gap closer in order");
  h.expect_frames(0, {a_held, a_joined}, "copy beyond next: held copies drain");
  h.reinject(as, af, a_held);
  h.reinject(as, af, a_joined);
  h.run(100);
  h.expect_slot_start(as, 8, 1030, kScan, 0, 60, "copy beyond next: held copy scanned");
  h.expect_slot_start(as, 9, 1090, kScan, 0, 30, "copy beyond next: joined copy scanned");

  // At next while every drain entry is taken: the copy is dropped and asks
  // for the drain, and the first one that finds a free entry starts it
  h.rij_frames.clear();
  std::vector<Seg> busy_held = h.take_drain_entries(0xB10, 3800, "copy at next");
  const unsigned bs = 12, bf = 0xB20;
  h.fill(bs, bf);
  Seg b_held{1030, 60, 3740, 114};
  h.packet(bs, bf, Seg{900, 100, 3745, 154});
  h.packet(bs, bf, b_held);
  h.packet(bs, bf, Seg{1000, 30, 3750, 84});
  h.run(200);
  h.expect_slot_start(bs, 2, 1000, kScan, 0, 30, "copy at next: gap closer");
  c = counts_of(h);
  h.packet(bs, bf, Seg{1030, 60, 3755, 114});
  h.packet(bs, bf, Seg{1020, 50, 3760, 104});
  h.run(200);
  h.expect_slot_start(bs, 3, 1030, kDrop, 0, 0, "copy at next: dropped");
  h.expect_slot_start(bs, 4, 1020, kDrop, 0, 0, "copy over next: dropped");
  h.expect_reason(bs, 3, kRsnHeldCopy, "copy at next: reason");
  h.expect_reason(bs, 4, kRsnHeldCopy, "copy over next: reason");
  expect_counts(h, c, {0, 2, 0, 0, 0, 0, 0}, {0, 0, 0, 2}, "copy at next");
  if (h.rij_frames.size() != 4 || h.msgs_of(bs, kMark)) h.fail("copy at next: drained without a free entry");
  // A copy beyond next inside the entry at next asks for the drain too
  h.reinject(8, 0xB10, busy_held[0]);
  h.run(50);
  h.packet(bs, bf, Seg{1040, 30, 3765, 84});
  h.run(400);
  h.expect_slot_start(bs, 5, 1040, kDrop, 0, 0, "copy beyond next: dropped, starts the drain");
  h.expect_reason(bs, 5, kRsnHeldCopy, "copy beyond next: reason");
  if (h.msgs_of(bs, kMark) != 1) h.fail("copy beyond next: its END starts the drain");
  h.expect_frames(4, {b_held}, "copy at next: the held copy drains");
  h.reinject(bs, bf, b_held);
  h.run(100);
  h.expect_slot_start(bs, 6, 1030, kScan, 0, 60, "copy at next: held copy scanned in order");
  if (h.msgs_of(bs, kDrainEnd) != 1) h.fail("copy at next: drain ends");

  // Tail hold while a drain entry is free: scanned up to the held run, held,
  // and ranked after the run in the drain its END starts
  h.fail_mode = 2;
  const unsigned cs = 1, cf = 0xB30;
  h.fill(cs, cf);
  Seg c_one{2100, 50, 3770, 104}, c_two{2150, 50, 3775, 104}, c_resend{2000, 180, 3780, 234};
  h.packet(cs, cf, Seg{1900, 100, 3785, 154}, true, 1);
  h.packet(cs, cf, c_one, true, 1);
  h.packet(cs, cf, c_two, true, 1);
  h.run(100);
  c = counts_of(h);
  size_t frames = h.rij_frames.size();
  h.packet(cs, cf, c_resend, true, 1);
  h.run(400);
  h.expect_slot_start(cs, 3, 2000, kScan, 0, 100, "tail hold: scans up to the run", false);
  h.expect_flags(cs, 3, true, true, "tail hold: flags");
  if (h.starts_of(cs).size() > 3 && h.starts_of(cs)[3].stream_off != 100) h.fail("tail hold: stream offset");
  expect_counts(h, c, {0, 0, 1, 0, 0, 0, 0}, {1, 0, 0, 0}, "tail hold");
  h.expect_frames(frames, {c_one, c_two, c_resend}, "tail hold: run first, the frame last");
  if (h.msgs_of(cs, kMark) != 1) h.fail("tail hold: its END starts the drain");
  h.reinject(cs, cf, c_one);
  h.reinject(cs, cf, c_two);
  h.reinject(cs, cf, c_resend);
  h.run(100);
  h.expect_slot_start(cs, 4, 2100, kScan, 0, 50, "tail hold: run scanned in order");
  h.expect_slot_start(cs, 5, 2150, kScan, 0, 50, "tail hold: run scanned in order");
  h.expect_slot_start(cs, 6, 2000, kNoscan, 0, 0, "tail hold: frame behind next");
  if (h.msgs_of(cs, kDrainEnd) != 1) h.fail("tail hold: drain ends");
  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0xB10 + k, busy_held[k]);
  h.run(100);

  // Every drain entry taken: a tail hold and a split resend take the wait
  // rule under either mode, and the first resend after a drain ends is held
  h.rij_frames.clear();
  busy_held = h.take_drain_entries(0xB40, 3880, "tail wait");
  frames = h.rij_frames.size();
  const unsigned ds = 2, df = 0xB50, es = 3, ef = 0xB51;
  h.fill(ds, df);
  h.fill(es, ef);
  Seg d_run{4100, 50, 3790, 104}, d_resend{4000, 150, 3795, 204};
  Seg e_held{4050, 50, 3960, 104}, e_resend{4000, 150, 3965, 204};
  h.packet(ds, df, Seg{3900, 100, 3970, 154});
  h.packet(ds, df, d_run);
  h.packet(es, ef, Seg{3900, 100, 3975, 154}, true, 1);
  h.packet(es, ef, e_held, true, 1);
  h.run(100);
  c = counts_of(h);
  h.packet(ds, df, d_resend);
  h.packet(es, ef, e_resend, true, 1);
  h.run(200);
  h.expect_slot_start(ds, 2, 4000, kDrop, 0, 0, "tail wait: dropped under fail open");
  h.expect_slot_start(es, 2, 4000, kDrop, 0, 0, "split wait busy: dropped under fail closed");
  h.expect_reason(ds, 2, kRsnOoo, "tail wait: reason");
  h.expect_reason(es, 2, kRsnOoo, "split wait busy: reason");
  h.expect_flags(ds, 2, false, false, "tail wait: flags");
  expect_counts(h, c, {0, 0, 2, 0, 0, 0, 0}, {0, 2, 0, 0}, "tail and split wait");
  if (h.rij_frames.size() != frames) h.fail("tail wait: nothing drains");
  h.reinject(8, 0xB40, busy_held[0]);
  h.run(50);
  c = counts_of(h);
  h.packet(ds, df, Seg{4000, 150, 3980, 204});
  h.run(400);
  h.expect_slot_start(ds, 3, 4000, kScan, 0, 100, "tail wait: resend held once an entry is free", false);
  h.expect_flags(ds, 3, true, true, "tail wait: resend flags");
  expect_counts(h, c, {0, 0, 1, 0, 0, 0, 0}, {1, 0, 0, 0}, "tail wait: resend");
  Seg d_resend_late{4000, 150, 3980, 204};
  h.expect_frames(frames, {d_run, d_resend_late}, "tail wait: the run, then the frame");
  h.reinject(ds, df, d_run);
  h.reinject(ds, df, d_resend_late);
  h.run(100);
  h.expect_slot_start(ds, 4, 4100, kScan, 0, 50, "tail wait: run in order");
  h.expect_slot_start(ds, 5, 4000, kNoscan, 0, 0, "tail wait: frame behind next");
  h.packet(es, ef, Seg{4000, 150, 3990, 204}, true, 1);
  h.run(400);
  h.expect_slot_start(es, 3, 4000, kScan, 0, 50, "split wait busy: pass 1 once an entry is free", false);
  h.expect_flags(es, 3, true, true, "split wait busy: pass 1 flags");
  Seg e_resend_late{4000, 150, 3990, 204};
  size_t e_frames = h.rij_frames.size() - 2;
  h.expect_frames(e_frames, {e_held, e_resend_late}, "split wait busy: held copy, then the frame");
  h.reinject(es, ef, e_held);
  h.reinject(es, ef, e_resend_late);
  h.run(100);
  h.expect_slot_start(es, 4, 4050, kScan, 0, 50, "split wait busy: held copy in order");
  h.expect_slot_start(es, 5, 4000, kScan, 100, 50, "split wait busy: pass 2", false);
  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0xB40 + k, busy_held[k]);
  h.run(100);

  // No free entry position: a frame over a held run wins under either mode.
  // It is scanned from next to its end and counts a hold overflow, and every
  // entry drains, those behind the new next as old data.
  for (int mode = 1; mode >= 0; mode--) {
    h.fail_mode = uint16_t(mode);
    const unsigned fs = mode ? 4 : 5, ff = 0xB60 + unsigned(mode);
    unsigned base = mode ? 4000 : 4020;
    h.fill(fs, ff);
    std::vector<Seg> full = {Seg{3100, 50, base, 104}, Seg{3200, 50, base + 2, 104}, Seg{3300, 50, base + 4, 104},
                             Seg{3400, 50, base + 6, 104}};
    h.packet(fs, ff, Seg{2900, 100, base + 8, 154});
    for (auto &sg : full) h.packet(fs, ff, sg);
    h.run(100);
    c = counts_of(h);
    frames = h.rij_frames.size();
    h.packet(fs, ff, Seg{3000, 150, base + 10, 204});
    h.run(400);
    h.expect_slot_start(fs, 5, 3000, kScan, 0, 150, "tail full: the frame wins", false);
    h.expect_flags(fs, 5, true, false, "tail full: flags");
    expect_counts(h, c, {0, 0, 1, 0, 0, 0, 0}, {0, 1, 0, 0}, "tail full");
    h.expect_frames(frames, full, "tail full: every held frame drains");
    h.reinject(fs, ff, full[0]);
    std::vector<Seg> again;
    for (unsigned k = 1; k < 4; k++) again.push_back(h.reinject(fs, ff, full[k]));
    h.run(200);
    h.expect_slot_start(fs, 6, 3100, kNoscan, 0, 0, "tail full: covered held copy behind next");
    for (unsigned k = 0; k < 3; k++)
      h.expect_slot_start(fs, 7 + k, 3200 + 100 * k, kHold, 0, 0, "tail full: held again");
    // Each gap closer drains what is held, and the frames beyond the next gap
    // are held again
    std::vector<Seg> pending = again;
    for (uint32_t gap = 3150; gap <= 3350; gap += 100) {
      h.packet(fs, ff, Seg{gap, 50, base + 14 + (gap - 3150) / 50, 104});
      h.run(400);
      std::vector<Seg> later;
      for (auto &sg : pending) {
        Seg r = h.reinject(fs, ff, sg);
        if (sg.seq > gap + 50) later.push_back(r);
      }
      h.run(200);
      pending = later;
    }
  }

  // No free entry position, a split resend over a held entry and a run:
  // scanned whole, and the run comes back behind next and is scanned from it
  h.fail_mode = 0;
  const unsigned gs = 6, gf = 0xB70;
  h.fill(gs, gf);
  std::vector<Seg> g_held = {Seg{650, 50, 4050, 104}, Seg{800, 50, 4052, 104}, Seg{900, 50, 4054, 104},
                             Seg{950, 50, 4056, 104}};
  h.packet(gs, gf, Seg{500, 100, 4058, 154});
  for (auto &sg : g_held) h.packet(gs, gf, sg);
  h.run(100);
  c = counts_of(h);
  frames = h.rij_frames.size();
  h.packet(gs, gf, Seg{600, 380, 4060, 434});
  h.run(400);
  h.expect_slot_start(gs, 5, 600, kScan, 0, 380, "split full: scanned whole over the run", false);
  expect_counts(h, c, {0, 0, 1, 0, 0, 0, 0}, {0, 1, 0, 0}, "split full");
  h.expect_frames(frames, g_held, "split full: every held frame drains");
  for (auto &sg : g_held) h.reinject(gs, gf, sg);
  h.run(100);
  for (unsigned k = 0; k < 3; k++) h.expect_slot_start(gs, 6 + k, g_held[k].seq, kNoscan, 0, 0, "split full: behind next");
  h.expect_slot_start(gs, 9, 950, kScan, 30, 20, "split full: last entry from next", false);

  for (unsigned slot : {as, bs, cs, ds, es, 4u, 5u, gs, 8u, 9u, 10u, 11u})
    if (h.msgs_of(slot, kMark) != h.msgs_of(slot, kDrainEnd)) h.fail("copy: drain of slot " + std::to_string(slot) + " ends");
  h.fail_mode = 0;
  std::printf("  [copy] %zu frames re-injected\n", h.rij_frames.size());
}

#if HELD_FLOWS > 2
// Twelve holds while the packet buffer refuses hold reads: the move queue
// fills, and holds wait at their START without losing or repeating a record
void move_stall_phase(Harness &h) {
  h.out.clear();
  h.rij_frames.clear();
  for (unsigned f = 0; f < 3; f++) {
    h.fill(12 + f, 0x300 + f);
    h.packet(12 + f, 0x300 + f, Seg{5000, 100, 1000 + 10 * f, 154});
  }
  h.pbf_stall = true;
  for (unsigned k = 0; k < 4; k++) {
    for (unsigned f = 0; f < 3; f++) {
      Seg sg{uint32_t(5200 + 100 * k), 50, 1100 + 40 * f + 10 * k, 104};
      h.up.push_back(start_rec(12 + f, 0x300 + f, sg));
      h.up.push_back(end_rec(12 + f, 0x300 + f, sg));
    }
  }
  h.run(300);
  if (h.up.empty()) h.fail("holds did not wait for the move queue");
  h.pbf_stall = false;
  for (int i = 0; i < 3000 && !h.up.empty(); i++) h.tick();
  h.run(500);
  size_t holds = 0;
  for (auto &o : h.out) {
    if (o.type == kStart && o.act == kHold) holds++;
  }
  if (holds != 12) h.fail("twelve holds, each once: " + std::to_string(holds));
  // Close the three gaps and take the re-injected frames back
  for (unsigned f = 0; f < 3; f++) h.packet(12 + f, 0x300 + f, Seg{5100, 100, 1300 + 10 * f, 154});
  h.run(1500);
  if (h.rij_frames.size() != 12) h.fail("twelve frames re-injected after the stall");
  for (auto &fr : h.rij_frames) {
    unsigned hd = fr[0] | (fr[1] << 8);
    Seg ref{0, 50, hd, 104};
    if (fr != Harness::frame_bytes(ref)) h.fail("re-injected bytes after the stall");
    unsigned f = (hd - 1100) / 40, k = ((hd - 1100) % 40) / 10;
    Seg back{uint32_t(5200 + 100 * k), 50, 1400 + 40 * f + 10 * k, 104};
    back.reinj = true;
    h.packet(12 + f, 0x300 + f, back);
  }
  h.run(200);
  std::printf("  [move stall] 12 holds, %zu frames re-injected\n", h.rij_frames.size());
}

// Sender of one flow: the highest byte sent and the ranges not yet delivered
struct Sender {
  uint32_t isn = 0, hi = 0;
  std::vector<std::pair<uint32_t, uint32_t>> missing;
  unsigned since_mark = 0;
};

void random_phase(Harness &h) {
  Model m;
  m.fail_mode = 2;
  h.fail_mode = 2;
  h.busy_percent = 30;
  h.out.clear();
  h.msgs.clear();
  h.rij_frames.clear();
  h.freed.clear();
  for (auto &c : h.hold_count) c = 0;
  const unsigned flows = 4;
  Sender snd[flows];
  bool rtl_busy[flows] = {};
  // A flow whose drain has ended waits until mw_flw frees its mark. Marks are
  // freed in the order of their DRAIN_END. The model takes the drain room as
  // given, which holds only while no ended drain still holds a mark.
  bool mark_held[flows] = {};
  std::deque<unsigned> ended;
  unsigned freed_seen = h.marks_freed;
  unsigned handle = 1000;
  size_t msgs_seen = 0, frames_seen = 0;
  std::vector<ExpStart> got[flows];
  std::map<unsigned, unsigned> flow_of_slot;
  for (unsigned f = 0; f < flows; f++) {
    h.fill(f, 0x200 + f);
    snd[f].isn = 100000u * (f + 1) + (f == 3 ? 0xFFFF0000u : 0);
    snd[f].hi = snd[f].isn;
  }
  h.out.clear();
  h.msgs.clear();

  auto push = [&](unsigned f, uint32_t seq, uint32_t len, bool good, bool reinj, unsigned hd) {
    Seg sg{seq, len, hd, 54 + len};
    sg.reinj = reinj;
    int group = f >= 2 ? 1 : 0;
    h.up.push_back(start_rec(f, 0x200 + f, sg, group));
    h.up.push_back(end_rec(f, 0x200 + f, sg, good));
    m.packet(f, Pkt{sg, good}, false, group);
    if (!reinj) snd[f].since_mark++;
  };

  auto next_handle = [&](uint32_t len) {
    unsigned hd = handle;
    handle += (54 + len + 255) / 256;
    if (handle > 4000) handle = 1000;
    return hd;
  };

  // Take what the unit did since the last call
  auto observe = [&]() {
    for (; freed_seen < h.marks_freed && !ended.empty(); freed_seen++) {
      mark_held[ended.front()] = false;
      ended.pop_front();
    }
    for (; msgs_seen < h.msgs.size(); msgs_seen++) {
      auto &msg = h.msgs[msgs_seen];
      if (msg.slot >= flows) {
        h.fail("drain message for an unused slot");
        continue;
      }
      if (msg.kind == kMark) {
        if (rtl_busy[msg.slot]) h.fail("second DRAIN_MARK without DRAIN_END");
        rtl_busy[msg.slot] = true;
        snd[msg.slot].since_mark = 0;
      } else if (msg.kind == kDrainEnd) {
        if (!rtl_busy[msg.slot]) h.fail("DRAIN_END without DRAIN_MARK");
        rtl_busy[msg.slot] = false;
        mark_held[msg.slot] = true;
        ended.push_back(msg.slot);
      }
    }
    for (; frames_seen < h.rij_frames.size(); frames_seen++) {
      auto &fr = h.rij_frames[frames_seen];
      unsigned hd = fr.size() >= 2 ? fr[0] | (fr[1] << 8) : 0;
      auto it = m.by_handle.find(hd);
      if (it == m.by_handle.end()) {
        h.fail("re-injected frame of no held packet");
        continue;
      }
      unsigned f = it->second.first;
      HeldSeg hs = it->second.second;
      Seg ref{hs.seq, hs.len, hs.handle, hs.frame_len};
      if (fr != Harness::frame_bytes(ref)) h.fail("re-injected frame bytes");
      if (m.flow[f].expect_rij.empty() || m.flow[f].expect_rij.front().handle != hd) {
        h.fail("re-injected frame out of sequence order");
      } else {
        m.flow[f].expect_rij.pop_front();
      }
      push(f, hs.seq, hs.len, true, true, next_handle(hs.len));
    }
  };

  const unsigned packets = 1500;
  for (unsigned n = 0; n < packets; n++) {
    // Wait for room: a few records queued, and no flow with many packets behind a drain
    for (int w = 0; w < 3000 && h.up.size() > 8; w++) {
      h.tick();
      observe();
    }
    unsigned f = h.rng() % flows;
    Sender &sd = snd[f];
    if (((rtl_busy[f] || m.flow[f].draining) && sd.since_mark >= 2) || (mark_held[f] && !rtl_busy[f])) {
      h.run(5);
      observe();
      continue;
    }
    uint32_t len = 1 + h.rng() % (h.chance(20) ? 1400 : 300);
    int pick = int(h.rng() % 100);
    bool good = !h.chance(5);
    uint32_t seq;
    // With a gap open, fill it half of the time (oldest first in most cases)
    int action = 0;
    if (sd.hi != sd.isn) {
      if (!sd.missing.empty() && pick < 8) {
        action = 4;
      } else if (!sd.missing.empty() && pick < 30 && !m.flow[f].held.empty() && m.flow[f].held.size() < 4) {
        action = 5;
      } else if (!sd.missing.empty() && pick < 50) {
        action = 2;
      } else {
        int p2 = int(h.rng() % 100);
        action = p2 < 75 ? 0 : (p2 < 87 ? 1 : 3);
      }
    }
    if (action == 0) {
      seq = sd.hi;
      sd.hi += len;
      if (!good) sd.missing.push_back({seq, len});
    } else if (action == 1) {
      uint32_t gap = 1 + h.rng() % 800;
      sd.missing.push_back({sd.hi, gap});
      seq = sd.hi + gap;
      sd.hi = seq + len;
      if (!good) sd.missing.push_back({seq, len});
    } else if (action == 2) {
      size_t k = h.chance(70) ? 0 : h.rng() % sd.missing.size();
      auto mr = sd.missing[k];
      uint32_t before = h.chance(30) ? h.rng() % 40 : 0;
      uint32_t after = h.chance(30) ? h.rng() % 40 : 0;
      if (int32_t(mr.first - before - sd.isn) < 0) before = 0;
      if (int32_t(sd.hi - (mr.first + mr.second + after)) < 0) after = 0;
      seq = mr.first - before;
      len = mr.second + before + after;
      if (len > 9000) len = 9000;
      if (good) sd.missing.erase(sd.missing.begin() + long(k));
    } else if (action == 4) {
      // One retransmission from the oldest gap to the highest byte sent
      seq = sd.missing[0].first;
      len = sd.hi - seq;
      if (len > 9000) len = 9000;
      if (good) {
        uint32_t end = seq + len;
        std::vector<std::pair<uint32_t, uint32_t>> rest;
        for (auto &mr : sd.missing)
          if (int32_t(mr.first + mr.second - end) > 0) rest.push_back(mr);
        sd.missing = rest;
      }
    } else if (action == 5) {
      // A go-back-N resend from the oldest gap with new data after the
      // highest byte sent, so held segments lie inside with new bytes after them
      seq = sd.missing[0].first;
      len = sd.hi - seq + 1 + h.rng() % 200;
      if (len > 9000) len = 9000;
      if (int32_t(seq + len - sd.hi) > 0) sd.hi = seq + len;
      if (good) {
        uint32_t end = seq + len;
        std::vector<std::pair<uint32_t, uint32_t>> rest;
        for (auto &mr : sd.missing)
          if (int32_t(mr.first + mr.second - end) > 0) rest.push_back(mr);
        sd.missing = rest;
      }
    } else {
      uint32_t span = sd.hi - sd.isn;
      uint32_t off = h.rng() % span;
      seq = sd.isn + off;
      if (len > span - off) len = span - off;
    }
    push(f, seq, len, good, false, next_handle(len));
    h.run(int(h.rng() % 4));
    observe();
  }

  // Close every gap from the model's next, then let everything finish
  for (int round = 0; round < 200; round++) {
    bool idle = true;
    for (unsigned f = 0; f < flows; f++) {
      FlowModel &fm = m.flow[f];
      if (fm.draining || rtl_busy[f] || mark_held[f] || !fm.expect_rij.empty()) {
        idle = false;
        continue;
      }
      if (fm.valid && (int32_t(snd[f].hi - fm.next) > 0 || !fm.held.empty())) {
        uint32_t len = std::min<uint32_t>(snd[f].hi - fm.next, 1000);
        if (len == 0) len = 1;
        push(f, fm.next, len, true, false, next_handle(len));
        idle = false;
      }
    }
    for (int w = 0; w < 400; w++) {
      h.tick();
      observe();
    }
    if (idle && h.up.empty()) break;
  }
  h.run(500);
  observe();

  // Per-flow output against the model
  for (auto &o : h.out) {
    if (o.type != kStart) continue;
    if (o.slot >= flows) {
      h.fail("output for an unused slot");
      continue;
    }
    got[o.slot].push_back(ExpStart{o.seq, o.act, o.scan_off, o.scan_len, o.stream_off, o.disc, o.anom, o.reason});
  }
  for (unsigned f = 0; f < flows; f++) {
    auto &want = m.flow[f].starts;
    if (got[f].size() != want.size()) {
      h.fail("flow " + std::to_string(f) + ": " + std::to_string(got[f].size()) + " STARTs out, model " +
             std::to_string(want.size()));
    }
    for (size_t k = 0; k < std::min(got[f].size(), want.size()); k++) {
      auto &g = got[f][k];
      auto &w = want[k];
      if (g.seq != w.seq || g.act != w.act || g.scan_off != w.scan_off || g.scan_len != w.scan_len ||
          (w.act == kScan && g.stream_off != w.stream_off) || g.disc != w.disc || g.anom != w.anom ||
          g.reason != w.reason) {
        char buf[300];
        std::snprintf(buf, sizeof buf,
                      "flow %u START %zu: seq %u act %d off %d len %d stream %u disc %d anom %d reason %d, model "
                      "seq %u act %d off %d len %d stream %u disc %d anom %d reason %d",
                      f, k, g.seq, g.act, g.scan_off, g.scan_len, g.stream_off, g.disc, g.anom, g.reason, w.seq,
                      w.act, w.scan_off, w.scan_len, w.stream_off, w.disc, w.anom, w.reason);
        h.fail(buf);
        break;
      }
    }
    if (rtl_busy[f]) h.fail("flow " + std::to_string(f) + " still draining at the end");
    if (!m.flow[f].expect_rij.empty()) h.fail("held frames never re-injected");
  }

  // Counts: decrements, holds, overflows, moves, frames
  unsigned passes = 0, marks = 0;
  for (auto &msg : h.msgs) {
    passes += msg.kind == kPass;
    marks += msg.kind == kMark;
  }
  if (passes != m.passes) h.fail("DRAIN_PASS messages " + std::to_string(passes) + ", model " + std::to_string(m.passes));
  if (h.hold_count[0] != m.holds) h.fail("holds counted " + std::to_string(h.hold_count[0]) + ", model " + std::to_string(m.holds));
  if (h.hold_count[1] != m.overflows) h.fail("overflows counted " + std::to_string(h.hold_count[1]) + ", model " + std::to_string(m.overflows));
  if (h.hold_count[8] != m.copies) h.fail("held copies counted " + std::to_string(h.hold_count[8]) + ", model " + std::to_string(m.copies));
  if (h.hold_count[2] != h.rij_frames.size()) h.fail("re-injected frames counted");
  if (h.hold_count[3] < m.defers) h.fail("fewer packets deferred than the model");
  if (h.hold_count[4] != marks) h.fail("drains counted against marks");
  std::vector<unsigned> freed = h.freed, held = m.held_handles;
  std::sort(freed.begin(), freed.end());
  std::sort(held.begin(), held.end());
  if (freed != held) h.fail("freed cells differ from the held frames");
  unsigned splits = 0;
  for (auto &o : h.out) splits += o.type == kStart && o.split;
  std::printf("  [random] %u packets, holds %u overflows %u held copies %u re-injected %zu deferred %u (model %u)"
              " drains %u split resends %u\n",
              packets, m.holds, m.overflows, m.copies, h.rij_frames.size(), h.hold_count[3], m.defers, marks,
              splits);
}
#endif

// ---------------------------------------------------------------------------
// Held frames lost to DRAM error responses. A frame is lost early when a
// write burst of its hold move gets an error B or one of its first four beats
// (the header beats that mw_prs parses) answers with a read error. Nothing of
// it goes to mw_prs, TRO_HELD_ERR counts it once and TRO_REINJ not at all,
// and its drain entry counts it down inside mw_tro. A frame whose read errors
// all lie on later beats is lost late. It goes out whole with rij_lost on its
// last beat and counts in TRO_HELD_ERR only, and the bench feeds it back with
// an END of FSTAT_LOST, at which its drain entry counts it down and nothing
// commits. Either way next stays at the lost frame's first byte, so the
// sender's resend is scanned in order. None of these frames is kept, so
// held_lost_valid stays low.

// Drain message kinds of one slot from message index on: 0 pass, 1 mark, 2 end
std::string kinds_of(const Harness &h, unsigned slot, size_t from = 0) {
  std::string k;
  for (size_t i = from; i < h.msgs.size(); i++)
    if (h.msgs[i].slot == slot) k += char('0' + h.msgs[i].kind);
  return k;
}

void expect_kinds(Harness &h, unsigned slot, size_t from, const std::string &want, const std::string &what) {
  std::string got = kinds_of(h, slot, from);
  if (got != want) h.fail(what + ": drain messages " + got + ", expected " + want);
}

// Stream offset of the index-th START of one slot
void expect_stream(Harness &h, unsigned slot, size_t index, uint32_t stream, const std::string &what) {
  auto v = h.starts_of(slot);
  if (index >= v.size())
    h.fail(what + ": START missing");
  else if (v[index].stream_off != stream)
    h.fail(what + ": stream offset " + std::to_string(v[index].stream_off) + ", expected " + std::to_string(stream));
}

// Lost and re-injected frames counted since before
void expect_lost_counts(Harness &h, const Counts &before, unsigned lost, unsigned reinjected,
                        const std::string &what) {
  if (h.hold_count[5] - before.hold[5] != lost)
    h.fail(what + ": TRO_HELD_ERR " + std::to_string(h.hold_count[5] - before.hold[5]) + ", expected " +
           std::to_string(lost));
  if (h.hold_count[2] - before.hold[2] != reinjected)
    h.fail(what + ": TRO_REINJ " + std::to_string(h.hold_count[2] - before.hold[2]) + ", expected " +
           std::to_string(reinjected));
}

// Frames still held once idle: TRO_HELD - TRO_REINJ - TRO_HELD_ERR since before
void expect_still_held(Harness &h, const Counts &before, unsigned held, const std::string &what) {
  unsigned holds = h.hold_count[0] - before.hold[0], sent = h.hold_count[2] - before.hold[2];
  unsigned lost = h.hold_count[5] - before.hold[5];
  if (holds - sent - lost != held)
    h.fail(what + ": " + std::to_string(holds - sent - lost) + " frames still held, expected " +
           std::to_string(held));
}

// One gap per error case, each from reset: a frame held beyond next (600
// bytes in three cells and eleven beats, or 100 bytes in three beats), then
// the gap closer. A round without errors follows, which takes the held slot
// that the lost frame left, so a stale error mark would lose that frame too.
// Two more flows then hold at once, which with two held-flow indices finds the
// pool full if the lost job kept its index (fail closed drops the second).
void lost_gap_phase(Harness &h) {
  struct Case {
    const char *what;
    unsigned len;
    int read_beats[2], write_bursts[2];
    bool late;
  };
  const Case cases[] = {
      {"read error on the first beat", 600, {0, -1}, {-1, -1}, false},
      {"read error on the last header beat", 600, {3, -1}, {-1, -1}, false},
      {"read error on the first beat after the header", 600, {4, -1}, {-1, -1}, true},
      {"read error on a middle beat", 600, {5, -1}, {-1, -1}, true},
      {"read error on the last beat", 600, {10, -1}, {-1, -1}, true},
      {"read errors on two beats", 600, {3, 8}, {-1, -1}, false},
      {"read errors on two beats after the header", 600, {6, 9}, {-1, -1}, true},
      {"read error on the last of three beats", 100, {2, -1}, {-1, -1}, false},
      {"write error on the first burst", 600, {-1, -1}, {0, -1}, false},
      {"write error on the middle burst", 600, {-1, -1}, {1, -1}, false},
      {"write error on the last burst", 600, {-1, -1}, {2, -1}, false},
      {"write errors on two bursts", 600, {-1, -1}, {0, 2}, false},
      {"write and read errors", 600, {9, -1}, {1, -1}, false},
  };
  const unsigned s = 2, f = 0x920;
  for (const Case &c : cases) {
    h.reset(5);
    h.begin_phase(2000);
    h.fail_mode = 1;
    unsigned write_errors = h.write_errors_sent, wanted_write_errors = 0;
    Counts start = counts_of(h);
    h.fill(s, f);
    h.packet(s, f, Seg{1000, 100, 10, 154});
    h.run(50);
    uint32_t seq = 1100;
    unsigned handle = 20;
    for (int clean = 0; clean < 2; clean++) {
      std::string what = std::string(c.what) + (clean ? ", next round" : "");
      Seg held{seq + 100, c.len, handle, c.len + 54}, closer{seq, 100, handle + 5, 154};
      Seg resend{seq + 100, c.len, handle + 10, c.len + 54};
      handle += 20;
      if (!clean) {
        for (int b : c.read_beats)
          if (b >= 0) h.read_error_on(held, unsigned(b));
        for (int b : c.write_bursts)
          if (b >= 0) {
            h.write_error_on(held, unsigned(b));
            wanted_write_errors++;
          }
      }
      Counts before = counts_of(h);
      size_t frames = h.rij_frames.size(), first = h.starts_of(s).size(), from = h.msgs.size();
      uint64_t beats = h.rij_beats;
      h.packet(s, f, held);
      h.run(200);
      h.packet(s, f, closer);
      h.run(500);
      h.expect_slot_start(s, first, seq + 100, kHold, 0, 0, what + ": held");
      h.expect_slot_start(s, first + 1, seq, kScan, 0, 100, what + ": gap closer");
      if (clean) {
        if (h.expect_frames(frames, {held}, what)) h.reinject(s, f, held);
        h.expect_kept(frames, kNotKept, -1, what);
        h.run(100);
        h.expect_slot_start(s, first + 2, seq + 100, kScan, 0, int(c.len), what + ": held copy in order");
        expect_kinds(h, s, from, "01002", what);
        expect_lost_counts(h, before, 0, 1, what);
      } else {
        size_t resent = first + 2;
        if (c.late) {
          if (h.expect_frames(frames, {held}, what, {0})) h.reinject_lost(s, f, held);
          h.expect_kept(frames, kNotKept, -1, what);
          h.run(100);
          h.expect_slot_start(s, first + 2, seq + 100, kScan, 0, int(c.len), what + ": lost frame decided at START");
          expect_kinds(h, s, from, "01002", what);
          resent++;
        } else {
          if (h.rij_frames.size() != frames || h.rij_beats != beats) h.fail(what + ": lost frame sent on rij");
          expect_kinds(h, s, from, "0102", what);
        }
        expect_lost_counts(h, before, 1, 0, what);
        h.packet(s, f, resend);
        h.run(150);
        h.expect_slot_start(s, resent, seq + 100, kScan, 0, int(c.len), what + ": resend in order", 0);
        expect_stream(h, s, resent, seq + 100 - 1000, what + ": resend");
        expect_counts(h, before, {2, 0, 0, 1, 0, 0, 0}, {1, 0, 0, 0}, what.c_str());
      }
      seq += 100 + c.len;
    }
    std::string what = c.what;
    h.packet(s, f, Seg{seq, 100, handle, 154});
    h.run(100);
    h.expect_slot_start(s, c.late ? 8 : 7, seq, kScan, 0, 100, what + ": last segment in order");
    if (h.write_errors_sent - write_errors != wanted_write_errors) h.fail(what + ": error B responses");
    for (unsigned k = 0; k < 2; k++) {
      h.fill(6 + k, 0x926 + k);
      h.packet(6 + k, 0x926 + k, Seg{1000, 100, 300 + 10 * k, 154});
    }
    for (unsigned k = 0; k < 2; k++) h.packet(6 + k, 0x926 + k, Seg{1200, 100, 305 + 10 * k, 154});
    h.run(200);
    for (unsigned k = 0; k < 2; k++) h.expect_slot_start(6 + k, 1, 1200, kHold, 0, 0, what + ": index given back");
    h.expect_lost({}, what + ": no kept frame lost");
    expect_still_held(h, start, 2, what);
  }
}

// A job of three frames with the middle one lost. The first is scanned, the
// third comes back beyond next and is held again, and the drain ends at its
// END. The resend of the lost frame starts a drain that brings the third back.
void lost_middle_phase(Harness &h) {
  h.begin_phase(2500);
  h.fail_mode = 1;
  const unsigned s = 3, f = 0x930;
  h.fill(s, f);
  Counts before = counts_of(h);
  Seg a{1200, 100, 700, 154}, b{1300, 100, 705, 154}, c{1400, 100, 710, 154};
  h.packet(s, f, Seg{1000, 100, 715, 154});
  h.read_error_on(b, 1);
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.packet(s, f, c);
  h.run(200);
  h.packet(s, f, Seg{1100, 100, 720, 154});
  h.run(500);
  Seg c_again = c;
  if (h.expect_frames(0, {a, c}, "lost middle: first and third re-injected")) {
    h.reinject(s, f, a);
    c_again = h.reinject(s, f, c);
  }
  h.run(300);
  h.expect_slot_start(s, 5, 1200, kScan, 0, 100, "lost middle: first frame in order");
  h.expect_slot_start(s, 6, 1400, kHold, 0, 0, "lost middle: third frame held again");
  expect_kinds(h, s, 0, "000010002", "lost middle: drain ends at the third frame");
  h.packet(s, f, Seg{1300, 100, 725, 154});
  h.run(500);
  h.expect_slot_start(s, 7, 1300, kScan, 0, 100, "lost middle: resend in order", 0);
  if (h.expect_frames(2, {c_again}, "lost middle: the third frame's second drain")) h.reinject(s, f, c_again);
  h.expect_kept(2, kNotKept, -1, "lost middle: a frame held again in a drain");
  h.run(200);
  h.packet(s, f, Seg{1500, 100, 730, 154});
  h.run(100);
  h.expect_slot_start(s, 8, 1400, kScan, 0, 100, "lost middle: third frame in order");
  h.expect_slot_start(s, 9, 1500, kScan, 0, 100, "lost middle: next segment in order");
  expect_kinds(h, s, 0, "00001000210020", "lost middle");
  expect_counts(h, before, {6, 0, 0, 4, 0, 0, 0}, {4, 0, 0, 0}, "lost middle");
  expect_lost_counts(h, before, 1, 3, "lost middle");
  h.expect_lost({}, "lost middle");
}

// The middle frame of three lost late. It goes out with rij_lost between the
// other two and comes back with a lost END, so next stays at its first byte,
// the third frame is held again and the drain ends at its END as in the early
// case. The resend of the lost frame then starts the drain of the third.
void lost_middle_late_phase(Harness &h) {
  h.begin_phase(2500);
  h.fail_mode = 1;
  const unsigned s = 3, f = 0x938;
  h.fill(s, f);
  Counts before = counts_of(h);
  Seg a{1200, 100, 750, 154}, b{1300, 400, 755, 454}, c{1700, 100, 760, 154};
  h.packet(s, f, Seg{1000, 100, 765, 154});
  h.read_error_on(b, 6);
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.packet(s, f, c);
  h.run(200);
  h.packet(s, f, Seg{1100, 100, 770, 154});
  h.run(500);
  Seg c_again = c;
  if (h.expect_frames(0, {a, b, c}, "lost middle late: all three re-injected", {1})) {
    h.reinject(s, f, a);
    h.reinject_lost(s, f, b);
    c_again = h.reinject(s, f, c);
  }
  h.run(300);
  h.expect_slot_start(s, 5, 1200, kScan, 0, 100, "lost middle late: first frame in order");
  h.expect_slot_start(s, 6, 1300, kScan, 0, 400, "lost middle late: lost frame decided at START");
  h.expect_slot_start(s, 7, 1700, kHold, 0, 0, "lost middle late: third frame held again");
  expect_kinds(h, s, 0, "0000100002", "lost middle late: drain ends at the third frame");
  expect_lost_counts(h, before, 1, 2, "lost middle late: first drain");
  h.packet(s, f, Seg{1300, 400, 775, 454});
  h.run(500);
  h.expect_slot_start(s, 8, 1300, kScan, 0, 400, "lost middle late: resend in order", 0);
  if (h.expect_frames(3, {c_again}, "lost middle late: the third frame's second drain")) h.reinject(s, f, c_again);
  h.expect_kept(3, kNotKept, -1, "lost middle late: a frame held again in a drain");
  h.run(200);
  h.packet(s, f, Seg{1800, 100, 780, 154});
  h.run(100);
  h.expect_slot_start(s, 9, 1700, kScan, 0, 100, "lost middle late: third frame in order");
  h.expect_slot_start(s, 10, 1800, kScan, 0, 100, "lost middle late: next segment in order");
  expect_kinds(h, s, 0, "000010000210020", "lost middle late");
  expect_counts(h, before, {6, 0, 0, 4, 0, 0, 0}, {4, 0, 0, 0}, "lost middle late");
  expect_lost_counts(h, before, 1, 3, "lost middle late");
  expect_still_held(h, before, 0, "lost middle late");
  h.expect_lost({}, "lost middle late");
}

// A lost frame with packets deferred behind its drain. The queue releases
// them, they are held beyond next, and the drain ends at the last one's END.
void lost_deferred_phase(Harness &h) {
  h.begin_phase(2600);
  h.fail_mode = 1;
  const unsigned s = 4, f = 0x940;
  h.fill(s, f);
  Counts before = counts_of(h);
  Seg a{1200, 100, 800, 154}, d1{1300, 50, 805, 104}, d2{1350, 50, 810, 104};
  h.packet(s, f, Seg{1000, 100, 815, 154});
  h.read_error_on(a, 2);
  h.packet(s, f, a);
  h.run(200);
  h.packet(s, f, Seg{1100, 100, 820, 154});
  h.packet(s, f, d1);
  h.packet(s, f, d2);
  h.run(500);
  if (!h.rij_frames.empty()) h.fail("lost deferred: lost frame sent on rij");
  if (h.hold_count[3] - before.hold[3] != 2) h.fail("lost deferred: two packets deferred");
  h.expect_slot_start(s, 3, 1300, kHold, 0, 0, "lost deferred: first deferred packet held");
  h.expect_slot_start(s, 4, 1350, kHold, 0, 0, "lost deferred: second deferred packet held");
  expect_kinds(h, s, 0, "0010002", "lost deferred: drain ends at the last deferred packet");
  h.packet(s, f, Seg{1200, 100, 825, 154});
  h.run(500);
  h.expect_slot_start(s, 5, 1200, kScan, 0, 100, "lost deferred: resend in order", 0);
  if (h.expect_frames(0, {d1, d2}, "lost deferred: deferred packets drain after the resend")) {
    h.reinject(s, f, d1);
    h.reinject(s, f, d2);
  }
  h.run(200);
  h.expect_slot_start(s, 6, 1300, kScan, 0, 50, "lost deferred: first held in order");
  h.expect_slot_start(s, 7, 1350, kScan, 0, 50, "lost deferred: second held in order");
  expect_kinds(h, s, 0, "001000210002", "lost deferred");
  expect_counts(h, before, {5, 0, 0, 3, 0, 0, 0}, {3, 0, 0, 0}, "lost deferred");
  expect_lost_counts(h, before, 1, 2, "lost deferred");

  // The loss can be applied while stage 3 is empty between a deferred START
  // and its END, here of a long frame whose END comes 300 cycles later
  before = counts_of(h);
  size_t from = h.msgs.size();
  Seg a2{1500, 100, 830, 154}, d3{1600, 50, 835, 104};
  h.read_error_on(a2, 0);
  h.packet(s, f, a2);
  h.run(200);
  h.packet(s, f, Seg{1400, 100, 840, 154});
  h.send({start_rec(s, f, d3)});
  h.run(300);
  h.send({end_rec(s, f, d3)});
  h.run(200);
  if (h.rij_frames.size() != 2) h.fail("lost deferred, late END: lost frame sent on rij");
  if (h.hold_count[3] - before.hold[3] != 1) h.fail("lost deferred, late END: one packet deferred");
  h.expect_slot_start(s, 10, 1600, kHold, 0, 0, "lost deferred, late END: deferred packet held");
  expect_kinds(h, s, from, "01002", "lost deferred, late END: drain ends at the deferred packet");
  h.packet(s, f, Seg{1500, 100, 845, 154});
  h.run(500);
  h.expect_slot_start(s, 11, 1500, kScan, 0, 100, "lost deferred, late END: resend in order", 0);
  if (h.expect_frames(2, {d3}, "lost deferred, late END")) h.reinject(s, f, d3);
  h.run(200);
  h.expect_slot_start(s, 12, 1600, kScan, 0, 50, "lost deferred, late END: held frame in order");
  expect_kinds(h, s, from, "010021002", "lost deferred, late END");
  expect_counts(h, before, {3, 0, 0, 2, 0, 0, 0}, {2, 0, 0, 0}, "lost deferred, late END");
  expect_lost_counts(h, before, 1, 1, "lost deferred, late END");
  h.expect_lost({}, "lost deferred");
}

// Lost frames of hold-timeout drains, each case from reset with next at
// 1,100. Fail open moves next to the first held frame. When that one is lost,
// the second still lies beyond next and takes fail open. When the second is
// lost, next stays at its first byte. Fail closed leaves next, so a lost
// frame alone ends the drain by itself, and a frame behind a lost one is
// dropped as beyond next.
void lost_timeout_phase(Harness &h) {
  const unsigned s = 5, f = 0x950;
  Counts before;
  size_t from = 0;
  auto begin = [&](bool closed) {
    h.reset(5);
    h.begin_phase(2700);
    h.fail_mode = closed;
    h.fill(s, f);
    h.packet(s, f, Seg{1000, 100, 900, 154});
    h.run(50);
    before = counts_of(h);
    from = h.msgs.size();
  };
  auto time_out = [&](const std::string &what) {
    h.flushes.clear();
    h.timeout = 5;
    h.tick_now += 10;
    for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
    if (h.flushes.size() != 1 || h.flushes[0].first != f) h.fail(what + ": flush request");
    h.flush(s, f);
    h.run(400);
    h.timeout = 0;
    if (h.hold_count[6] - before.hold[6] != 1) h.fail(what + ": one timeout");
  };
  Seg a{1200, 100, 905, 154}, b{1300, 100, 910, 154};

  // Fail open, first frame lost
  std::string what = "timeout open, first lost";
  begin(false);
  h.read_error_on(a, 0);
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.run(200);
  time_out(what);
  if (h.expect_frames(0, {b}, what)) h.reinject(s, f, b);
  h.expect_kept(0, kNotKept, -1, what);
  h.run(200);
  h.expect_slot_start(s, 3, 1300, kScan, 0, 100, what + ": second frame fails open", 1);
  expect_kinds(h, s, from, "001002", what);
  h.packet(s, f, Seg{1200, 100, 915, 154});
  h.run(100);
  h.expect_slot_start(s, 4, 1200, kNoscan, 0, 0, what + ": resend behind next");
  expect_counts(h, before, {0, 1, 0, 3, 1, 0, 0}, {2, 0, 0, 0}, what.c_str());
  expect_lost_counts(h, before, 1, 1, what);
  h.expect_lost({}, what);

  // Fail open, second frame lost: next stays at its first byte
  what = "timeout open, second lost";
  begin(false);
  h.read_error_on(b, 2);
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.run(200);
  time_out(what);
  if (h.expect_frames(0, {a}, what)) h.reinject(s, f, a);
  h.run(200);
  h.expect_slot_start(s, 3, 1200, kScan, 0, 100, what + ": first frame after the skip", 1);
  expect_kinds(h, s, from, "001002", what);
  h.packet(s, f, Seg{1300, 100, 935, 154});
  h.run(100);
  h.expect_slot_start(s, 4, 1300, kScan, 0, 100, what + ": resend in order", 0);
  expect_counts(h, before, {1, 0, 0, 3, 1, 0, 0}, {2, 0, 0, 0}, what.c_str());
  expect_lost_counts(h, before, 1, 1, what);
  h.expect_lost({}, what);

  // Fail closed, one frame, lost: the drain ends with nothing re-injected
  what = "timeout closed, lost";
  begin(true);
  h.read_error_on(a, 1);
  h.packet(s, f, a);
  h.run(200);
  time_out(what);
  if (!h.rij_frames.empty()) h.fail(what + ": lost frame sent on rij");
  expect_kinds(h, s, from, "0102", what);
  h.packet(s, f, Seg{1100, 200, 945, 254});
  h.run(100);
  h.expect_slot_start(s, 2, 1100, kScan, 0, 200, what + ": gap closer in order", 0);
  expect_counts(h, before, {1, 0, 0, 1, 0, 0, 0}, {1, 0, 0, 0}, what.c_str());
  expect_lost_counts(h, before, 1, 0, what);
  h.expect_lost({}, what);

  // Fail closed, first of two lost: the second is dropped beyond next
  what = "timeout closed, first lost";
  begin(true);
  h.read_error_on(a, 0);
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.run(200);
  time_out(what);
  if (h.expect_frames(0, {b}, what)) h.reinject(s, f, b);
  h.run(200);
  h.expect_slot_start(s, 3, 1300, kDrop, 0, 0, what + ": second frame dropped");
  h.expect_reason(s, 3, kRsnOoo, what);
  expect_kinds(h, s, from, "001002", what);
  h.packet(s, f, Seg{1100, 300, 960, 354});
  h.run(100);
  h.expect_slot_start(s, 4, 1100, kScan, 0, 300, what + ": gap closer in order", 0);
  expect_counts(h, before, {1, 0, 0, 3, 0, 1, 0}, {2, 0, 1, 0}, what.c_str());
  expect_lost_counts(h, before, 1, 1, what);
  h.expect_lost({}, what);

  // Fail open, first frame lost late. Its START takes the skip, but its lost
  // END leaves the skip to the second frame, which carries ST_TRO_DISC too.
  what = "timeout open, first lost late";
  begin(false);
  Seg la{1200, 400, 970, 454}, lb{1600, 100, 975, 154};
  h.read_error_on(la, 5);
  h.packet(s, f, la);
  h.packet(s, f, lb);
  h.run(200);
  time_out(what);
  if (h.expect_frames(0, {la, lb}, what, {0})) {
    h.reinject_lost(s, f, la);
    h.reinject(s, f, lb);
  }
  h.expect_kept(0, kNotKept, -1, what);
  h.expect_kept(1, kNotKept, -1, what);
  h.run(200);
  h.expect_slot_start(s, 3, 1200, kScan, 0, 400, what + ": lost frame after the skip", 1);
  h.expect_slot_start(s, 4, 1600, kScan, 0, 100, what + ": second frame after the skip", 1);
  expect_stream(h, s, 4, 600, what + ": second frame");
  expect_kinds(h, s, from, "0010002", what);
  h.packet(s, f, Seg{1200, 400, 980, 454});
  h.run(100);
  h.expect_slot_start(s, 5, 1200, kNoscan, 0, 0, what + ": resend behind next");
  expect_counts(h, before, {0, 1, 0, 3, 1, 0, 0}, {2, 0, 0, 0}, what.c_str());
  expect_lost_counts(h, before, 1, 1, what);
  expect_still_held(h, before, 0, what);
  h.expect_lost({}, what);
}

// Drain entries given back by lost frames. Five flows one after another each
// lose their held frame. Every drain starts and ends, a sixth flow's drain
// brings its frame back, and each lost flow's resend and next segment are
// scanned in order. With 64 held-flow indices four flows then lose frames in
// drains that run at once.
void lost_entries_phase(Harness &h) {
  h.begin_phase(3000);
  h.fail_mode = 0;
  Counts before = counts_of(h);
  for (unsigned k = 0; k < 5; k++) {
    unsigned s = 8 + k, f = 0x960 + k;
    h.fill(s, f);
    Seg a{1200, 100, 1000 + 20 * k, 154};
    h.packet(s, f, Seg{1000, 100, 1005 + 20 * k, 154});
    h.read_error_on(a, 0);
    h.packet(s, f, a);
    h.run(200);
    h.packet(s, f, Seg{1100, 100, 1010 + 20 * k, 154});
    h.run(400);
    expect_kinds(h, s, 0, "00102", "lost entries: flow " + std::to_string(k));
  }
  if (!h.rij_frames.empty()) h.fail("lost entries: lost frames sent on rij");
  const unsigned t = 13, g = 0x96F;
  h.fill(t, g);
  Seg held{1200, 100, 1200, 154};
  h.packet(t, g, Seg{1000, 100, 1205, 154});
  h.packet(t, g, held);
  h.run(200);
  h.packet(t, g, Seg{1100, 100, 1210, 154});
  h.run(400);
  if (h.expect_frames(0, {held}, "lost entries: a later drain starts")) h.reinject(t, g, held);
  h.run(100);
  expect_kinds(h, t, 0, "001002", "lost entries: later drain");
  for (unsigned k = 0; k < 5; k++) {
    unsigned s = 8 + k, f = 0x960 + k;
    h.packet(s, f, Seg{1200, 100, 1300 + 10 * k, 154});
    h.packet(s, f, Seg{1300, 100, 1305 + 10 * k, 154});
  }
  h.run(200);
  for (unsigned k = 0; k < 5; k++) {
    std::string what = "lost entries: flow " + std::to_string(k);
    h.expect_slot_start(8 + k, 3, 1200, kScan, 0, 100, what + ": resend in order", 0);
    h.expect_slot_start(8 + k, 4, 1300, kScan, 0, 100, what + ": next segment in order", 0);
  }
  expect_lost_counts(h, before, 5, 1, "lost entries");
  if (h.hold_count[4] - before.hold[4] != 6) h.fail("lost entries: six drains started");

#if HELD_FLOWS > 2
  // Four drains at once, each with its frame lost
  before = counts_of(h);
  size_t from = h.msgs.size();
  for (unsigned k = 0; k < 4; k++) {
    Seg a{1500, 100, 1400 + 20 * k, 154};
    h.read_error_on(a, k % 3);
    h.packet(8 + k, 0x960 + k, a);
  }
  h.run(200);
  for (unsigned k = 0; k < 4; k++) h.packet(8 + k, 0x960 + k, Seg{1400, 100, 1405 + 20 * k, 154});
  h.run(500);
  for (unsigned k = 0; k < 4; k++)
    expect_kinds(h, 8 + k, from, "0102", "lost entries at once: flow " + std::to_string(k));
  if (h.rij_frames.size() != 1) h.fail("lost entries at once: lost frames sent on rij");
  Seg held2{1400, 100, 1500, 154};
  h.packet(t, g, held2);
  h.run(200);
  h.packet(t, g, Seg{1300, 100, 1505, 154});
  h.run(400);
  if (h.expect_frames(1, {held2}, "lost entries at once: a later drain starts")) h.reinject(t, g, held2);
  for (unsigned k = 0; k < 4; k++) h.packet(8 + k, 0x960 + k, Seg{1500, 100, 1510 + 10 * k, 154});
  h.run(200);
  for (unsigned k = 0; k < 4; k++)
    h.expect_slot_start(8 + k, 7, 1500, kScan, 0, 100, "lost entries at once: resend in order", 0);
  expect_lost_counts(h, before, 4, 1, "lost entries at once");
#endif
  h.expect_lost({}, "lost entries");
}

// Each part starts from reset, so a drain left open by one does not hold up the next
void lost_phases(Harness &h) {
  h.busy_percent = 30;
  uint64_t late = h.rij_lost_frames;
  for (auto part : {lost_gap_phase, lost_middle_phase, lost_middle_late_phase, lost_deferred_phase,
                    lost_timeout_phase, lost_entries_phase}) {
    h.reset(5);
    part(h);
  }
  if (!h.read_error_lines.empty() || !h.write_error_lines.empty()) h.fail("lost: an error was never given");
  if (h.rij_lost_frames - late != 6)
    h.fail("lost: " + std::to_string(h.rij_lost_frames - late) + " frames sent with rij_lost, expected 6");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Harness h(7, 100);
  h.reset(3);
  h.wait_init();

  // Flow A in slot 3: 1000 in order, 1200 and 1300 held, 1100 closes the gap
  const unsigned slot = 3, flow = 0x123;
  h.fill(slot, flow);
  Seg s0{1000, 100, 10, 154}, s2{1200, 100, 20, 154}, s3{1300, 50, 30, 104}, s1{1100, 100, 40, 154};
  Seg s4{1350, 600, 50, 654};
  h.packet(slot, flow, s0);
  h.packet(slot, flow, s2);
  h.packet(slot, flow, s3);
  h.run(200);
  h.expect_start(0, 1000, kScan, 0, 100, "in order");
  h.expect_start(1, 1200, kHold, 0, 0, "first hold");
  h.expect_start(2, 1300, kHold, 0, 0, "second hold");
  if (h.freed.size() != 2 || h.freed[0] != 20 || h.freed[1] != 30) h.fail("held frames' cells not freed in order");
  if (h.hold_count[0] != 2) h.fail("two holds counted");

  // The gap closer, then at once a packet of the flow that must be deferred
  h.packet(slot, flow, s1);
  h.packet(slot, flow, s4);
  h.run(300);
  h.expect_start(3, 1100, kScan, 0, 100, "gap closer");
  if (h.starts() != 4) h.fail("deferred packet left before the re-injected ones");
  if (h.rij_frames.size() != 2) {
    h.fail("two re-injected frames");
  } else {
    if (h.rij_frames[0] != Harness::frame_bytes(s2)) h.fail("first re-injected frame bytes");
    if (h.rij_frames[1] != Harness::frame_bytes(s3)) h.fail("second re-injected frame bytes");
  }

  // mw_prs parses the re-injected frames and mw_flw sends them with the slot
  Seg r2 = s2, r3 = s3;
  r2.reinj = r3.reinj = true;
  r2.handle = 60;
  r3.handle = 70;
  h.packet(slot, flow, r2);
  h.run(20);
  if (h.starts() != 5) h.fail("deferred packet left before the last re-injected frame");
  h.packet(slot, flow, r3);
  h.run(100);
  h.expect_start(4, 1200, kScan, 0, 100, "re-injected 1200");
  h.expect_start(5, 1300, kScan, 0, 50, "re-injected 1300");
  h.expect_start(6, 1350, kScan, 0, 600, "deferred 1350 after the drain");

  // Decision channel: a decrement per START from mw_flw, one mark, one end
  {
    std::vector<int> kinds;
    for (auto &m : h.msgs) {
      kinds.push_back(m.kind);
      if (m.slot != slot) h.fail("drain message for another slot");
    }
    // Each START's decrement comes at its END, after the mark when that END starts a drain
    std::vector<int> want = {kPass, kPass, kPass, kMark, kPass, kPass, kPass, kPass, kDrainEnd};
    if (kinds != want) {
      std::string k;
      for (int x : kinds) k += char('0' + x);
      h.fail("drain messages " + k + ", expected 000100002");
    }
  }

  // Partial overlap of a held segment: the held copy wins. The segment is
  // scanned up to the held run and held itself (a tail hold), and comes back
  // after the run as old data.
  h.msgs.clear();
  size_t base_starts = h.starts();
  Seg p1{2100, 100, 80, 154}, p0{1950, 200, 90, 254};
  h.packet(slot, flow, p1);
  h.packet(slot, flow, p0);
  h.run(300);
  h.expect_start(base_starts, 2100, kHold, 0, 0, "hold beyond 1950");
  h.expect_start(base_starts + 1, 1950, kScan, 0, 150, "overlap cut at the held segment");
  h.expect_flags(slot, base_starts + 1, true, true, "tail hold flags");
  h.expect_frames(2, {p1, p0}, "held frame, then the tail hold");
  Seg rp1 = p1, rp0 = p0;
  rp1.reinj = rp0.reinj = true;
  rp1.handle = 100;
  rp0.handle = 105;
  h.packet(slot, flow, rp1);
  h.packet(slot, flow, rp0);
  h.run(50);
  h.expect_start(base_starts + 2, 2100, kScan, 0, 100, "held copy scanned whole");
  h.expect_start(base_starts + 3, 1950, kNoscan, 0, 0, "tail frame behind next");
  h.expect_flags(slot, base_starts + 3, false, false, "tail frame flags");

  // A held segment that ends with the new bytes stops the scan like one that
  // runs past them, and its first copy is scanned when it comes back
  base_starts = h.starts();
  size_t frames = h.rij_frames.size();
  Seg c1{2300, 50, 140, 104}, c0{2200, 150, 150, 204};
  h.packet(slot, flow, c1);
  h.packet(slot, flow, c0);
  h.run(300);
  h.expect_start(base_starts, 2300, kHold, 0, 0, "hold 2300");
  h.expect_start(base_starts + 1, 2200, kScan, 0, 100, "new copy stops at the held one");
  h.expect_frames(frames, {c1, c0}, "held frame at the new next, then the tail hold");
  Seg rc1 = c1, rc0 = c0;
  rc1.reinj = rc0.reinj = true;
  rc1.handle = 160;
  rc0.handle = 165;
  h.packet(slot, flow, rc1);
  h.packet(slot, flow, rc0);
  h.run(50);
  h.expect_start(base_starts + 2, 2300, kScan, 0, 50, "first copy scanned in order");
  h.expect_start(base_starts + 3, 2200, kNoscan, 0, 0, "tail frame of 2200 behind next");
  {
    bool anom = false;
    size_t n = 0;
    for (auto &o : h.out)
      if (o.type == kStart && n++ == base_starts + 1) anom = o.anom;
    if (!anom) h.fail("held bytes in the new copy set the anomaly flag");
  }

  // A bad END on the gap closer starts nothing
  base_starts = h.starts();
  frames = h.rij_frames.size();
  Seg b2{2400, 100, 110, 154}, b1{2200, 200, 120, 254};
  h.packet(slot, flow, b2);
  h.packet(slot, flow, b1, false);
  h.run(200);
  if (h.rij_frames.size() != frames) h.fail("re-injection after a bad END");
  h.packet(slot, flow, b1);
  h.run(300);
  if (h.rij_frames.size() != frames + 1) h.fail("no re-injection after the good resend");
  Seg rb2 = b2;
  rb2.reinj = true;
  rb2.handle = 130;
  h.packet(slot, flow, rb2);
  h.run(50);
  h.expect_start(base_starts + 3, 2400, kScan, 0, 100, "held segment after the resend");

  // Two held segments from the same byte go back in the order they were held
  base_starts = h.starts();
  frames = h.rij_frames.size();
  Seg t1{2600, 50, 170, 104}, t2{2600, 100, 175, 154}, t0{2500, 100, 180, 154};
  h.packet(slot, flow, t1);
  h.packet(slot, flow, t2);
  h.packet(slot, flow, t0);
  h.run(300);
  h.expect_start(base_starts + 1, 2600, kHold, 0, 0, "longer copy from the same byte held");
  if (h.rij_frames.size() != frames + 2) {
    h.fail("two frames from the same byte re-injected");
  } else {
    if (h.rij_frames[frames] != Harness::frame_bytes(t1)) h.fail("first held of a tie goes first");
    if (h.rij_frames[frames + 1] != Harness::frame_bytes(t2)) h.fail("second held of a tie goes second");
  }
  Seg rt1 = t1, rt2 = t2;
  rt1.reinj = rt2.reinj = true;
  rt1.handle = 190;
  rt2.handle = 195;
  h.packet(slot, flow, rt1);
  h.packet(slot, flow, rt2);
  h.run(50);
  h.expect_start(base_starts + 3, 2600, kScan, 0, 50, "first copy of the tie");
  h.expect_start(base_starts + 4, 2600, kScan, 50, 50, "second copy trimmed");

  // Five held segments: the fifth takes the fail mode, closed then open
  base_starts = h.starts();
  h.fail_mode = 1;
  for (int k = 0; k < 5; k++) {
    Seg s{uint32_t(3000 + 100 * k), 50, unsigned(200 + 2 * k), 104};
    h.packet(slot, flow, s);
  }
  h.run(300);
  for (int k = 0; k < 4; k++) h.expect_start(base_starts + k, 3000 + 100 * k, kHold, 0, 0, "four held");
  h.expect_start(base_starts + 4, 3400, kDrop, 0, 0, "fifth dropped, fail closed");
  if (h.hold_count[1] != 1) h.fail("overflow counted once");
  h.fail_mode = 0;
  frames = h.rij_frames.size();
  Seg o5{3500, 50, 220, 104};
  h.packet(slot, flow, o5);
  h.run(800);
  h.expect_start(base_starts + 5, 3500, kScan, 0, 50, "fifth scanned, fail open");
  if (h.rij_frames.size() != frames + 4) h.fail("fail open re-injects the four held frames");
  // They come back behind next and pass unscanned, which ends the drain
  for (int k = 0; k < 4; k++) {
    Seg r{uint32_t(3000 + 100 * k), 50, unsigned(300 + k), 104};
    r.reinj = true;
    h.packet(slot, flow, r);
  }
  h.run(100);
  for (int k = 0; k < 4; k++) h.expect_start(base_starts + 6 + k, 3000 + 100 * k, kNoscan, 0, 0, "old held copies");
  if (h.msgs.empty() || h.msgs.back().kind != kDrainEnd) h.fail("drain after fail open ends");

  // Hold timeout, fail open: next skips to the nearest held segment, the held
  // frames are re-injected and the first is scanned as a discontinuity
  h.fail_mode = 0;
  base_starts = h.starts();
  frames = h.rij_frames.size();
  h.msgs.clear();
  Seg w1{3800, 50, 410, 104}, w0{3700, 50, 400, 104};
  h.packet(slot, flow, w1);
  h.packet(slot, flow, w0);
  h.run(100);
  if (!h.flushes.empty()) h.fail("flush request before the timeout");
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 200 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != flow || h.flushes[0].second != 0) {
    h.fail("one hold-timeout flush request for the flow");
  }
  {
    Rec fl;
    fl.type = kFlush;
    fl.slot = slot;
    fl.flow = flow;
    h.send({fl});
  }
  h.run(300);
  {
    // mw_flw counts the FLUSH in flight, so it gets a PASS, after the mark of its drain
    std::vector<int> kinds;
    for (auto &m : h.msgs) kinds.push_back(m.kind);
    std::vector<int> want = {kPass, kPass, kMark, kPass};
    if (kinds != want) h.fail("messages around a timeout FLUSH: PASS, PASS, MARK, PASS");
  }
  if (h.rij_frames.size() != frames + 2) {
    h.fail("fail open after a timeout re-injects both held frames");
  } else {
    if (h.rij_frames[frames] != Harness::frame_bytes(w0)) h.fail("nearest held frame first after a timeout");
  }
  Seg rw0 = w0, rw1 = w1;
  rw0.reinj = rw1.reinj = true;
  rw0.handle = 440;
  rw1.handle = 450;
  unsigned inorder_before = h.evt_count[0], ooo_before = h.evt_count[3], open_before = h.evt_count[4];
  h.packet(slot, flow, rw0);
  h.packet(slot, flow, rw1);
  h.run(100);
  // Both frames lie beyond the next before the timeout and take fail open
  if (h.evt_count[0] != inorder_before || h.evt_count[3] != ooo_before + 2 || h.evt_count[4] != open_before + 2) {
    h.fail("frames after a fail-open timeout count out of order and fail open, not in order");
  }
  h.expect_start(base_starts + 2, 3700, kScan, 0, 50, "first frame after the skipped gap");
  h.expect_start(base_starts + 3, 3800, kScan, 0, 50, "frame beyond next takes fail open, not another hold");
  {
    size_t n = 0;
    for (auto &o : h.out) {
      if (o.type != kStart) continue;
      if (n == base_starts + 2 && !o.disc) h.fail("discontinuity after a timeout skip");
      if (n == base_starts + 3 && !o.disc) h.fail("discontinuity at the second skipped gap");
      n++;
    }
  }
  if (h.hold_count[6] != 1) h.fail("one timeout counted");
  h.timeout = 0;
  Seg w2{3750, 50, 460, 104};
  h.packet(slot, flow, w2);
  h.run(300);
  h.expect_start(base_starts + 4, 3750, kNoscan, 0, 0, "gap filled after the timeout is old data");

  // Hold timeout, fail closed: the held frames come back and are dropped and
  // counted, and the gap is closed by the sender's retransmission
  h.fail_mode = 1;
  base_starts = h.starts();
  frames = h.rij_frames.size();
  h.flushes.clear();
  Seg x1{4000, 50, 480, 104}, x2{4100, 50, 490, 104};
  h.packet(slot, flow, x1);
  h.packet(slot, flow, x2);
  h.run(100);
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 200 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1) h.fail("flush request, fail closed");
  {
    Rec fl;
    fl.type = kFlush;
    fl.slot = slot;
    fl.flow = flow;
    h.send({fl});
  }
  h.run(300);
  h.timeout = 0;
  if (h.rij_frames.size() != frames + 2) {
    h.fail("fail closed after a timeout re-injects both held frames");
  } else if (h.rij_frames[frames] != Harness::frame_bytes(x1)) {
    h.fail("lowest held frame first after a fail-closed timeout");
  }
  unsigned overflows_before = h.hold_count[1];
  Seg rx1 = x1, rx2 = x2;
  rx1.reinj = rx2.reinj = true;
  rx1.handle = 520;
  rx2.handle = 530;
  h.packet(slot, flow, rx1);
  h.packet(slot, flow, rx2);
  h.run(100);
  h.expect_start(base_starts + 2, 4000, kDrop, 0, 0, "re-injected frame dropped after a fail-closed timeout");
  h.expect_start(base_starts + 3, 4100, kDrop, 0, 0, "second frame dropped, not held again");
  if (h.hold_count[7] != 2) h.fail("two held frames dropped and counted");
  if (h.hold_count[1] != overflows_before) h.fail("timeout drops are not hold overflows");
  Seg xr{3850, 350, 500, 404};
  h.packet(slot, flow, xr);
  h.run(100);
  h.expect_start(base_starts + 4, 3850, kScan, 0, 350, "retransmission scanned whole after the drop");
  h.fail_mode = 0;

  // Hold timeout, fail open, two held copies with no gap between them. Both
  // count as gaps, and only the first carries the discontinuity.
  base_starts = h.starts();
  frames = h.rij_frames.size();
  h.flushes.clear();
  Seg y0{4300, 50, 540, 104}, y1{4350, 50, 550, 104};
  h.packet(slot, flow, y1);
  h.packet(slot, flow, y0);
  h.run(100);
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 200 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1) h.fail("flush request, two copies");
  h.flush(slot, flow);
  h.run(300);
  h.timeout = 0;
  if (h.rij_frames.size() != frames + 2) h.fail("both contiguous copies re-injected");
  {
    Seg ry0 = y0, ry1 = y1;
    ry0.reinj = ry1.reinj = true;
    ry0.handle = 560;
    ry1.handle = 570;
    unsigned inorder_before = h.evt_count[0], ooo_before = h.evt_count[3], open_before = h.evt_count[4];
    h.packet(slot, flow, ry0);
    h.packet(slot, flow, ry1);
    h.run(100);
    if (h.evt_count[0] != inorder_before || h.evt_count[3] != ooo_before + 2 ||
        h.evt_count[4] != open_before + 2) {
      h.fail("contiguous copies of a fail-open timeout count out of order and fail open");
    }
    h.expect_start(base_starts + 2, 4300, kScan, 0, 50, "first copy after the skipped gap");
    h.expect_start(base_starts + 3, 4350, kScan, 0, 50, "contiguous second copy");
    size_t n = 0;
    for (auto &o : h.out) {
      if (o.type != kStart) continue;
      if (n == base_starts + 2 && !o.disc) h.fail("discontinuity on the first copy");
      if (n == base_starts + 3 && o.disc) h.fail("no discontinuity on the contiguous copy");
      n++;
    }
  }

  epoch_phase(h);
  owed_phase(h);
  cut_phase(h);
  split_wait_phase(h);
  timeout_next_phase(h);
  partial_phase(h);
  flush_running_phase(h);
  overtake_phase(h);
  gone_phase(h);
  wait_phase(h);
  copy_phase(h);

#if HELD_FLOWS > 2
  move_stall_phase(h);
  random_phase(h);
#endif

  // Reset in mid-drain: a drain has started and its frames are being read
  {
    const unsigned rslot = 6, rflow = 0x66;
    h.fill(rslot, rflow);
    Seg m0{9000, 100, 600, 154}, m2{9200, 1400, 610, 1454}, m1{9100, 100, 620, 154};
    h.packet(rslot, rflow, m0);
    h.packet(rslot, rflow, m2);
    h.run(100);
    size_t before = h.rij_frames.size();
    h.packet(rslot, rflow, m1);
    for (int i = 0; i < 400 && !h.dut->rij_valid; i++) h.tick();
    if (!h.dut->rij_valid) h.fail("re-injection under way before the reset");
    h.run(3);
    if (h.rij_frames.size() != before) h.fail("reset taken after the re-injected frame left");
  }
  h.reset(5);
  h.out.clear();
  h.msgs.clear();
  h.rij_frames.clear();
  h.freed.clear();

  // A FILL offered in the first cycle after reset, then a whole hold and drain
  h.fill(5, 0x55);
  Seg n0{1000, 100, 700, 154}, n2{1200, 100, 710, 154}, n1{1100, 100, 720, 154};
  h.packet(5, 0x55, n0);
  h.packet(5, 0x55, n2);
  h.packet(5, 0x55, n1);
  h.run(300);
  h.expect_start(0, 1000, kScan, 0, 100, "first packet after reset");
  h.expect_start(1, 1200, kHold, 0, 0, "hold after reset");
  h.expect_start(2, 1100, kScan, 0, 100, "gap closed after reset");
  if (h.rij_frames.size() != 1 || h.rij_frames[0] != Harness::frame_bytes(n2)) h.fail("re-injection after reset");
  if (h.msgs.size() < 4 || h.msgs[2].kind != kMark) h.fail("drain mark after reset");

#if HELD_FLOWS == 2
  // Pool full: two flows hold the only two indices, and a third flow's gap
  // takes its fail mode until one of them drains
  {
    h.fail_mode = 1;
    unsigned ovf = h.hold_count[1];
    for (unsigned k = 0; k < 3; k++) {
      h.fill(8 + k, 0x80 + k);
      h.packet(8 + k, 0x80 + k, Seg{1000, 100, 800 + 10 * k, 154});
    }
    h.run(50);
    base_starts = h.starts();
    for (unsigned k = 0; k < 3; k++) h.packet(8 + k, 0x80 + k, Seg{1200, 100, 830 + 10 * k, 154});
    h.run(200);
    h.expect_start(base_starts, 1200, kHold, 0, 0, "first flow takes an index");
    h.expect_start(base_starts + 1, 1200, kHold, 0, 0, "second flow takes the other");
    h.expect_start(base_starts + 2, 1200, kDrop, 0, 0, "third flow finds the pool full");
    if (h.hold_count[1] != ovf + 1) h.fail("pool full counted as an overflow");
    frames = h.rij_frames.size();
    h.packet(8, 0x80, Seg{1100, 100, 860, 154});
    h.run(300);
    if (h.rij_frames.size() != frames + 1) h.fail("first flow drains");
    Seg back{1200, 100, 870, 154};
    back.reinj = true;
    h.packet(8, 0x80, back);
    h.run(200);
    h.packet(10, 0x82, Seg{1200, 100, 880, 154});
    h.run(100);
    h.expect_start(base_starts + 5, 1200, kHold, 0, 0, "index back in the pool");
    h.fail_mode = 0;
  }
#endif

  if (h.rij_lost_frames != 0) h.fail("rij_lost on a frame read without an error");
  lost_phases(h);

  h.dut->final();
  std::printf("  holds %u overflows %u re-injected %u deferred %u drains %u errors %u timeouts %u dropped %u\n",
              h.hold_count[0], h.hold_count[1], h.hold_count[2], h.hold_count[3], h.hold_count[4],
              h.hold_count[5], h.hold_count[6], h.hold_count[7]);
  if (h.errors) {
    std::printf("FAIL test-tro-hold: %u errors\n", h.errors);
    return 1;
  }
  std::printf("PASS test-tro-hold: %llu cycles\n", (unsigned long long)h.cycle);
  return 0;
}
