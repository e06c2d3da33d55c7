// mw_tro: ST_TRO_COPY on the re-injected copy of a frame that a split pass held
#include <cstdio>
#include <string>
#include <vector>

#include "Vmw_tro.h"
#include "tro_bench.h"
#include "verilated.h"

namespace {

using namespace tro_bench;

// Split resend under fail closed. Next at 600 with 650 to 699 held, a resend
// of 600 to 749 is split. The drain sends the held copy (no mark) and then
// the frame, whose copy carries ST_TRO_COPY. Packets of the flow deferred
// behind the drain, one of them a second copy of the resend with the same
// sequence number and length, carry neither bit.
void split_phase(Harness &h) {
  h.begin_phase(1000);
  h.fail_mode = 1;
  const unsigned s = 0, f = 0xA00;
  h.fill(s, f);
  Seg held{650, 50, 100, 104}, resend{600, 150, 110, 204};
  h.packet(s, f, Seg{500, 100, 105, 154});
  h.packet(s, f, held);
  h.packet(s, f, resend);
  // Both reach mw_tro while the drain runs
  h.packet(s, f, Seg{750, 50, 115, 104});
  h.packet(s, f, Seg{600, 150, 120, 204});
  h.run(400);
  h.expect_slot_start(s, 2, 600, kScan, 0, 50, "split: pass 1 scans up to the held entry");
  h.expect_frames(0, {held, resend}, "split: held copy, then the frame");
  h.expect_marks(s, "--s", "split: before the copies");
  h.expect_kept(0, kKeptJob, 0, "split: held copy in the kept job");
  h.expect_kept(1, kKeptFrame, 0, "split: copy keeps its epoch");
  h.expect_sent("split: held copy counted in");
  h.reinject(s, f, held);
  h.reinject(s, f, resend);
  h.run(200);
  h.expect_slot_start(s, 3, 650, kScan, 0, 50, "split: held copy in order");
  h.expect_slot_start(s, 4, 600, kScan, 100, 50, "split: copy scanned after the held copy");
  h.expect_slot_start(s, 5, 750, kScan, 0, 50, "split: deferred packet after the copy");
  h.expect_slot_start(s, 6, 600, kNoscan, 0, 0, "split: deferred second resend is old data");
  h.expect_marks(s, "--s-c--", "split");
  h.packet(s, f, Seg{800, 50, 125, 104});
  h.run(100);
  h.expect_marks(s, "--s-c---", "split: later packet");
  if (h.msgs_of(s, kMark) != 1 || h.msgs_of(s, kDrainEnd) != 1) h.fail("split: one drain");
}

// A copy split again under fail open. With 650 to 699 and 750 to 799 held, a
// resend of 600 to 849 is split, its copy is split again behind the first held
// copy, and the extended drain brings the second held copy and then the frame
// once more. Both copies of the frame carry the bit, the second one without
// ST_TRO_SPLIT.
void split_again_phase(Harness &h) {
  h.begin_phase(1200);
  h.fail_mode = 0;
  const unsigned s = 1, f = 0xA01;
  h.fill(s, f);
  Seg one{650, 50, 130, 104}, two{750, 50, 135, 104}, resend{600, 250, 145, 304};
  h.packet(s, f, Seg{500, 100, 140, 154});
  h.packet(s, f, one);
  h.packet(s, f, two);
  h.packet(s, f, resend);
  h.packet(s, f, Seg{850, 50, 150, 104});
  h.run(400);
  h.expect_slot_start(s, 3, 600, kScan, 0, 50, "split again: pass 1");
  h.expect_frames(0, {one, two, resend}, "split again: first drain");
  h.reinject(s, f, one);
  Seg two_again = h.reinject(s, f, two);
  Seg resend_again = h.reinject(s, f, resend);
  h.run(400);
  h.expect_slot_start(s, 4, 650, kScan, 0, 50, "split again: first held copy in order");
  h.expect_slot_start(s, 5, 750, kHold, 0, 0, "split again: second held copy held again");
  h.expect_slot_start(s, 6, 600, kScan, 100, 50, "split again: pass 2 splits again");
  h.expect_frames(3, {two_again, resend_again}, "split again: extended drain");
  h.expect_kept(0, kKeptJob, 0, "split again: first held copy");
  h.expect_kept(1, kKeptJob, 0, "split again: second held copy");
  h.expect_kept(2, kKeptFrame, 0, "split again: copy");
  h.expect_kept(3, kKeptJob, 0, "split again: second held copy held again");
  h.expect_kept(4, kKeptFrame, 0, "split again: copy split again");
  h.expect_sent("split again: held copies counted in");
  h.reinject(s, f, two_again);
  h.reinject(s, f, resend_again);
  h.run(200);
  h.expect_slot_start(s, 7, 750, kScan, 0, 50, "split again: second held copy in order");
  h.expect_slot_start(s, 8, 600, kScan, 200, 50, "split again: pass 3 scans the rest");
  h.expect_slot_start(s, 9, 850, kScan, 0, 50, "split again: deferred packet");
  h.expect_marks(s, "---s--b-c-", "split again");
  if (h.msgs_of(s, kMark) != 1 || h.msgs_of(s, kDrainEnd) != 1) h.fail("split again: one drain, extended");
}

// Drains without a split: a gap closer's drain, and a hold-timeout FLUSH's
// drain under fail open. No START carries the bit.
void no_split_phase(Harness &h) {
  h.begin_phase(1400);
  h.fail_mode = 0;
  const unsigned s = 2, f = 0xA02;
  h.fill(s, f);
  Seg a{1200, 100, 160, 154}, b{1300, 50, 165, 104};
  h.packet(s, f, Seg{1000, 100, 170, 154});
  h.packet(s, f, a);
  h.packet(s, f, b);
  h.packet(s, f, Seg{1100, 100, 175, 154});
  h.packet(s, f, Seg{1350, 50, 180, 104});
  h.run(400);
  h.expect_frames(0, {a, b}, "no split: gap closer's drain");
  h.expect_kept(0, kNotKept, -1, "no split: first gap hold");
  h.expect_kept(1, kNotKept, -1, "no split: second gap hold");
  h.reinject(s, f, a);
  h.reinject(s, f, b);
  h.run(200);
  h.expect_slot_start(s, 4, 1200, kScan, 0, 100, "no split: first held copy");
  h.expect_slot_start(s, 6, 1350, kScan, 0, 50, "no split: deferred packet");
  h.expect_marks(s, "-------", "no split: gap closer");

  Seg c{1500, 50, 185, 104}, d{1600, 50, 190, 104};
  h.packet(s, f, c);
  h.packet(s, f, d);
  h.run(100);
  h.flushes.clear();
  h.timeout = 5;
  h.tick_now += 10;
  for (int i = 0; i < 300 && h.flushes.empty(); i++) h.tick();
  if (h.flushes.size() != 1 || h.flushes[0].first != f) h.fail("no split: flush request");
  h.flush(s, f);
  h.run(300);
  h.timeout = 0;
  h.expect_frames(2, {c, d}, "no split: timeout drain");
  h.expect_kept(2, kNotKept, -1, "no split: first frame of the timeout drain");
  h.expect_kept(3, kNotKept, -1, "no split: second frame of the timeout drain");
  h.expect_sent("no split");
  h.reinject(s, f, c);
  h.reinject(s, f, d);
  h.run(200);
  h.expect_slot_start(s, 9, 1500, kScan, 0, 50, "no split: first frame of the timeout drain");
  h.expect_marks(s, "-----------", "no split: timeout drain");
}

// A resend over held bytes at next while every drain entry is taken waits
// (dropped). Once an entry is free, its next copy has nothing to scan in pass
// 1, so the frame is a plain hold (no ST_TRO_SPLIT) whose END starts the
// drain, and its copy, which comes back last, carries no mark either
void plain_hold_phase(Harness &h) {
  h.begin_phase(1600);
  h.fail_mode = 1;
  std::vector<Seg> busy = h.take_drain_entries(0x700, 3400, "plain hold");
  const unsigned s = 12, f = 0x710;
  h.fill(s, f);
  Seg one{3200, 100, 3500, 154}, two{3300, 50, 3505, 104}, resend{3100, 300, 3520, 354};
  Seg again{3100, 300, 3525, 354};
  h.packet(s, f, Seg{3000, 100, 3510, 154});
  h.packet(s, f, one);
  h.packet(s, f, two);
  h.packet(s, f, Seg{3100, 100, 3515, 154});
  h.packet(s, f, resend);
  h.run(200);
  h.expect_slot_start(s, 4, 3100, kDrop, 0, 0, "plain hold: waits for a drain entry");
  h.reinject(8, 0x700, busy[0]);
  h.run(50);
  h.packet(s, f, again);
  h.run(600);
  h.expect_slot_start(s, 5, 3100, kHold, 0, 0, "plain hold: entry at next");
  h.expect_frames(4, {one, two, again}, "plain hold: held entries, then the frame");
  h.expect_kept(4, kNotKept, -1, "plain hold: first held entry");
  h.expect_kept(5, kNotKept, -1, "plain hold: second held entry");
  h.expect_kept(6, kNotKept, -1, "plain hold: frame held over held bytes at next");
  h.expect_sent("plain hold");
  h.reinject(s, f, one);
  h.reinject(s, f, two);
  h.reinject(s, f, again);
  h.run(200);
  h.expect_slot_start(s, 8, 3100, kScan, 250, 50, "plain hold: the frame after the held copies");
  h.expect_marks(s, "---------", "plain hold");
  for (unsigned k = 1; k < 4; k++) h.reinject(8 + k, 0x700 + k, busy[k]);
  h.run(100);
  for (unsigned k = 0; k < 4; k++) h.expect_marks(8 + k, "----", "plain hold: busy flow " + std::to_string(k));
}

// Held frames of split drains lost to DRAM errors. A frame with an error
// response on a beat of its re-injection read or on a B of its hold move is
// lost: none of its bytes goes to mw_prs, TRO_HELD_ERR counts it once,
// TRO_REINJ does not, and its drain entry counts it down. Next stays at its
// first byte. The mark goes on the split frame's copy when it comes back and
// on nothing else.
void read_error_phase(Harness &h) {
  h.begin_phase(1800);
  h.fail_mode = 1;
  // The held copy of a kept job is counted in no later than its kept frame's loss
  auto sent_before_lost = [&](const std::string &what) {
    if (h.sent_pulses.empty() || h.lost_cycles.empty() || h.sent_pulses.back().first > h.lost_cycles.back())
      h.fail(what + ": held_sent after held_lost");
  };

  // The held copy lost: the frame's copy comes back and is scanned from the
  // lost frame's first byte
  const unsigned s = 3, f = 0xA03;
  h.fill(s, f);
  Seg held{650, 50, 200, 104}, resend{600, 150, 205, 204};
  h.packet(s, f, Seg{500, 100, 210, 154});
  h.read_error_on(held, 0);
  h.packet(s, f, held);
  unsigned lost = h.hold_count[5], reinjected = h.hold_count[2];
  h.packet(s, f, resend);
  h.run(400);
  bool sent = h.expect_frames(0, {resend}, "read error: only the copy is re-injected");
  h.expect_kept(0, kKeptFrame, 0, "read error: copy");
  if (h.hold_count[5] != lost + 1) h.fail("read error: one lost frame counted");
  if (h.hold_count[2] != reinjected + 1) h.fail("read error: lost frame counted as re-injected");
  if (sent) h.reinject(s, f, resend);
  h.run(200);
  h.expect_slot_start(s, 3, 600, kScan, 50, 100, "read error: copy scanned from the lost frame's first byte");
  h.expect_marks(s, "--sc", "read error: lost frame before the copy");
  if (h.msgs_of(s, kDrainEnd) != 1) h.fail("read error: drain ends");
  h.expect_lost({}, "read error: a lost held copy is not kept");

  // The split frame itself lost on the last beat. Its epoch stamp of pass 1
  // is reported, and the held copy of its job comes back under that epoch.
  // A MAC copy of the resend deferred behind the drain, with the same
  // sequence number and length, is released after the held copy and carries
  // no mark, because the loss took the mark with it.
  const unsigned t = 4, g = 0xA04;
  h.fill(t, g);
  Seg t_first{500, 100, 230, 154}, t_held{650, 50, 220, 104}, t_resend{600, 150, 225, 204};
  Seg t_again{600, 150, 235, 204};
  t_first.epoch = t_held.epoch = 4;
  t_resend.epoch = 5;
  t_again.epoch = 6;
  h.packet(t, g, t_first);
  h.packet(t, g, t_held);
  h.run(200);
  size_t frames = h.rij_frames.size();
  h.read_error_on(t_resend, 3);
  h.packet(t, g, t_resend);
  h.packet(t, g, t_again);
  h.run(400);
  sent = h.expect_frames(frames, {t_held}, "lost copy: only the held copy is re-injected");
  h.expect_kept(frames, kKeptJob, 5, "lost copy: held copy in the kept job");
  Seg t_back = t_held;
  t_back.epoch = 5;
  if (sent) h.reinject(t, g, t_back);
  h.run(200);
  h.expect_slot_start(t, 3, 650, kScan, 0, 50, "lost copy: held copy in order");
  h.expect_slot_start(t, 4, 600, kScan, 100, 50, "lost copy: deferred MAC copy of the resend");
  if (h.msgs_of(t, kMark) != 1 || h.msgs_of(t, kDrainEnd) != 1) h.fail("lost copy: drain ends");
  h.expect_lost({5}, "lost copy: reported with the epoch of pass 1");
  sent_before_lost("lost copy");
  h.expect_marks(t, "--s--", "lost copy: the mark went with the loss");

  // The held copy lost on its last beat with a packet deferred behind the
  // drain. The slot is left with no drain, so a later packet leaves at once.
  const unsigned u = 5, k = 0xA05;
  h.fill(u, k);
  Seg u_held{650, 50, 240, 104}, u_resend{600, 150, 245, 204};
  h.packet(u, k, Seg{500, 100, 250, 154});
  h.read_error_on(u_held, 1);
  h.packet(u, k, u_held);
  frames = h.rij_frames.size();
  h.packet(u, k, u_resend);
  h.packet(u, k, Seg{750, 50, 255, 104});
  h.run(400);
  if (h.expect_frames(frames, {u_resend}, "lost frame: only the copy is re-injected")) h.reinject(u, k, u_resend);
  h.expect_kept(frames, kKeptFrame, 0, "lost frame: copy");
  h.run(200);
  h.expect_slot_start(u, 3, 600, kScan, 50, 100, "lost frame: copy scanned from next");
  h.expect_slot_start(u, 4, 750, kScan, 0, 50, "lost frame: deferred packet after the copy");
  if (h.msgs_of(u, kDrainEnd) != 1 || h.msgs.back().kind != kDrainEnd || h.msgs.back().slot != u)
    h.fail("lost frame: drain ends after the deferred packet");
  h.packet(u, k, Seg{800, 50, 260, 104});
  h.run(100);
  h.expect_slot_start(u, 5, 800, kScan, 0, 50, "lost frame: later packet not deferred");
  h.expect_marks(u, "--sc--", "lost frame");

  // A tail hold's copy lost to an error B on its hold move. The copy is kept
  // like a split frame's, so its loss is reported with its epoch too.
  const unsigned v = 14, w = 0xA0E;
  h.fill(v, w);
  Seg v_first{500, 100, 270, 154}, v_held{630, 60, 275, 114}, v_resend{600, 90, 280, 144};
  v_first.epoch = v_held.epoch = 7;
  v_resend.epoch = 8;
  h.packet(v, w, v_first);
  h.packet(v, w, v_held);
  h.run(200);
  frames = h.rij_frames.size();
  h.write_error_on(v_resend, 0);
  h.packet(v, w, v_resend);
  h.run(400);
  h.expect_slot_start(v, 2, 600, kScan, 0, 30, "lost tail copy: tail hold");
  sent = h.expect_frames(frames, {v_held}, "lost tail copy: only the held copy is re-injected");
  h.expect_kept(frames, kKeptJob, 8, "lost tail copy: held copy in the kept job");
  Seg v_back = v_held;
  v_back.epoch = 8;
  if (sent) h.reinject(v, w, v_back);
  h.run(200);
  h.expect_slot_start(v, 3, 630, kScan, 0, 60, "lost tail copy: held copy in order");
  if (h.msgs_of(v, kMark) != 1 || h.msgs_of(v, kDrainEnd) != 1) h.fail("lost tail copy: drain ends");
  h.expect_marks(v, "--s-", "lost tail copy");
  sent_before_lost("lost tail copy");

  if (h.hold_count[5] != lost + 4) h.fail("read errors: four lost frames counted");
  if (!h.rij_cur.empty()) h.fail("read errors: part of a frame re-injected");
  h.expect_lost({5, 8}, "read errors");
  h.expect_sent("read errors: held copies of kept jobs counted in, lost ones not");
}

// A split frame lost late. With 650 to 699 held, the resend 600 to 1049 (eight
// beats) has a read error on beat 5, so its copy goes out whole with rij_lost
// and comes back with a lost END. Its START is decided like any copy and
// carries the mark, and its END clears the mark and commits nothing. The
// kept frame goes on to mw_vdt, so held_lost stays low, and the held copy of
// its job is still counted in. A MAC copy of the resend deferred behind the
// drain is released after it, scanned from the same next and unmarked.
void late_loss_phase(Harness &h) {
  h.begin_phase(2000);
  h.fail_mode = 1;
  const unsigned s = 15, f = 0xA0F;
  h.fill(s, f);
  Seg first{500, 100, 400, 154}, held{650, 50, 405, 104}, resend{600, 450, 410, 504};
  Seg again{600, 450, 415, 504};
  first.epoch = held.epoch = 4;
  resend.epoch = 5;
  again.epoch = 6;
  h.packet(s, f, first);
  h.packet(s, f, held);
  h.run(200);
  unsigned lost = h.hold_count[5], reinjected = h.hold_count[2];
  h.read_error_on(resend, 5);
  h.packet(s, f, resend);
  h.packet(s, f, again);
  h.run(500);
  h.expect_slot_start(s, 2, 600, kScan, 0, 50, "late loss: pass 1 scans up to the held entry");
  bool sent = h.expect_frames(0, {held, resend}, "late loss: held copy, then the frame with rij_lost", {1});
  h.expect_kept(0, kKeptJob, 5, "late loss: held copy in the kept job");
  h.expect_kept(1, kKeptFrame, 5, "late loss: copy keeps its epoch");
  Seg held_back = held;
  held_back.epoch = 5;
  if (sent) {
    h.reinject(s, f, held_back);
    h.reinject_lost(s, f, resend);
  }
  h.run(300);
  h.expect_slot_start(s, 3, 650, kScan, 0, 50, "late loss: held copy in order");
  h.expect_slot_start(s, 4, 600, kScan, 100, 350, "late loss: lost copy decided at START");
  h.expect_slot_start(s, 5, 600, kScan, 100, 350, "late loss: deferred MAC copy scanned from the same next");
  h.expect_marks(s, "--s-c-", "late loss: the lost END took the mark");
  if (h.msgs_of(s, kMark) != 1 || h.msgs_of(s, kDrainEnd) != 1 || h.msgs.back().kind != kDrainEnd ||
      h.msgs.back().slot != s)
    h.fail("late loss: drain ends after the deferred packet");
  if (h.hold_count[5] != lost + 1) h.fail("late loss: one lost frame counted");
  if (h.hold_count[2] != reinjected + 1) h.fail("late loss: lost frame counted as re-injected");
  h.packet(s, f, Seg{1050, 50, 420, 104});
  h.run(100);
  h.expect_slot_start(s, 6, 1050, kScan, 0, 50, "late loss: later packet not deferred");
  h.expect_marks(s, "--s-c--", "late loss");
  h.expect_lost({}, "late loss: a kept frame lost late is not reported");
  h.expect_sent("late loss: held copy counted in");
}

// Kept epochs. Every frame of a job that a kept pass pushed (pass 1 of a split
// resend or tail hold, or a copy split again) carries rij_kept with the epoch
// stamp of that pass's START, and each frame but the kept one pulses
// held_sent. The bench plays mw_prs and a rule swap: frames of epoch 1 are
// held, the resend is stamped 2, the swap follows, and a frame re-injected
// without rij_kept is stamped 3. No epoch change is seen inside a kept job.
void kept_phase(Harness &h) {
  h.begin_phase(2400);
  h.fail_mode = 0;
  auto stamped = [](Seg s, unsigned epoch) {
    s.epoch = epoch;
    return s;
  };
  auto epoch_change = [&](unsigned slot, size_t index, bool chg, const std::string &what) {
    auto v = h.starts_of(slot);
    if (index >= v.size())
      h.fail(what + ": START missing");
    else if (v[index].epoch_chg != chg)
      h.fail(what + ": epoch change " + std::to_string(v[index].epoch_chg));
  };

  // Split resend: next at 600, 650 to 699 held, the resend 600 to 749
  const unsigned s = 6, f = 0xA06;
  h.fill(s, f);
  Seg held = stamped(Seg{650, 50, 300, 104}, 1), resend = stamped(Seg{600, 150, 305, 204}, 2);
  h.packet(s, f, stamped(Seg{500, 100, 310, 154}, 1));
  h.packet(s, f, held);
  h.packet(s, f, resend);
  h.run(400);
  h.expect_frames(0, {held, resend}, "kept split");
  h.expect_kept(0, kKeptJob, 2, "kept split: held copy");
  h.expect_kept(1, kKeptFrame, 2, "kept split: copy");
  h.reinject(s, f, stamped(held, 2));
  h.reinject(s, f, resend);
  h.run(200);
  h.expect_slot_start(s, 4, 600, kScan, 100, 50, "kept split: copy");
  h.expect_marks(s, "--s-c", "kept split");
  epoch_change(s, 3, false, "kept split: held copy");
  epoch_change(s, 4, false, "kept split: copy");

  // A gap closer's drain after the swap is not kept, so its frame is stamped 3
  Seg later = stamped(Seg{800, 50, 315, 104}, 2);
  h.packet(s, f, later);
  h.run(200);
  h.packet(s, f, stamped(Seg{750, 50, 318, 104}, 3));
  h.run(400);
  h.expect_frames(2, {later}, "kept split: later gap");
  h.expect_kept(2, kNotKept, -1, "kept split: later gap");
  h.reinject(s, f, stamped(later, 3));
  h.run(200);
  h.expect_slot_start(s, 7, 800, kScan, 0, 50, "kept split: later gap's frame in order");
  epoch_change(s, 7, false, "kept split: later gap's frame");

  // Tail hold: next at 600, 630 to 689 held, the resend 600 to 689
  const unsigned t = 7, g = 0xA07;
  h.fill(t, g);
  Seg t_held = stamped(Seg{630, 60, 320, 114}, 1), t_resend = stamped(Seg{600, 90, 325, 144}, 2);
  h.packet(t, g, stamped(Seg{500, 100, 330, 154}, 1));
  h.packet(t, g, t_held);
  h.packet(t, g, t_resend);
  h.run(400);
  h.expect_slot_start(t, 2, 600, kScan, 0, 30, "kept tail: scanned up to the held run");
  h.expect_frames(3, {t_held, t_resend}, "kept tail");
  h.expect_kept(3, kKeptJob, 2, "kept tail: held copy");
  h.expect_kept(4, kKeptFrame, 2, "kept tail: copy");
  h.reinject(t, g, stamped(t_held, 2));
  h.reinject(t, g, t_resend);
  h.run(200);
  h.expect_slot_start(t, 4, 600, kNoscan, 0, 0, "kept tail: copy behind next");
  h.expect_marks(t, "--s-c", "kept tail");

  // A copy split again: 650 to 699 and 750 to 799 held, the resend 600 to 849.
  // The second held copy is held again and comes back in the job that the
  // copy's second pass pushes, so every frame keeps the stamp of pass 1.
  const unsigned a = 13, b = 0xA0D;
  h.fill(a, b);
  Seg one = stamped(Seg{650, 50, 340, 104}, 1), two = stamped(Seg{750, 50, 345, 104}, 1);
  Seg a_resend = stamped(Seg{600, 250, 350, 304}, 2);
  h.packet(a, b, stamped(Seg{500, 100, 355, 154}, 1));
  h.packet(a, b, one);
  h.packet(a, b, two);
  h.packet(a, b, a_resend);
  h.packet(a, b, stamped(Seg{850, 50, 360, 104}, 2));
  h.run(400);
  h.expect_frames(5, {one, two, a_resend}, "kept split again: first drain");
  h.expect_kept(5, kKeptJob, 2, "kept split again: first held copy");
  h.expect_kept(6, kKeptJob, 2, "kept split again: second held copy");
  h.expect_kept(7, kKeptFrame, 2, "kept split again: copy");
  h.reinject(a, b, stamped(one, 2));
  Seg two_again = h.reinject(a, b, stamped(two, 2));
  Seg resend_again = h.reinject(a, b, a_resend);
  h.run(400);
  h.expect_slot_start(a, 6, 600, kScan, 100, 50, "kept split again: pass 2 splits again");
  h.expect_frames(8, {two_again, resend_again}, "kept split again: extended drain");
  h.expect_kept(8, kKeptJob, 2, "kept split again: second held copy held again");
  h.expect_kept(9, kKeptFrame, 2, "kept split again: copy split again");
  h.reinject(a, b, two_again);
  h.reinject(a, b, resend_again);
  h.run(200);
  h.expect_slot_start(a, 8, 600, kScan, 200, 50, "kept split again: pass 3");
  h.expect_marks(a, "---s--b-c-", "kept split again");
  for (size_t k = 4; k <= 9; k++) epoch_change(a, k, false, "kept split again: START " + std::to_string(k));
  h.expect_lost({}, "kept: nothing lost");
  h.expect_sent("kept: held copies of kept jobs counted in");
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Harness h(11, 100);
  h.reset(3);
  h.wait_init();

  split_phase(h);
  size_t copies = h.copies();
  split_again_phase(h);
  copies += h.copies();
  no_split_phase(h);
  copies += h.copies();
  plain_hold_phase(h);
  copies += h.copies();
  kept_phase(h);
  copies += h.copies();
  read_error_phase(h);
  copies += h.copies();
  late_loss_phase(h);
  copies += h.copies();
  if (copies != 10) h.fail("copies marked " + std::to_string(copies) + ", expected 10");
  if (h.rij_lost_frames != 1) h.fail(std::to_string(h.rij_lost_frames) + " frames sent with rij_lost, expected 1");

  h.dut->final();
  if (h.errors) {
    std::printf("FAIL test-tro-copy: %u errors\n", h.errors);
    return 1;
  }
  std::printf("PASS test-tro-copy: %llu cycles, %zu copies marked\n", (unsigned long long)h.cycle, copies);
  return 0;
}
