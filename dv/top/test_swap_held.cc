// Swaps with held segments and drains (included by test_content.cc)

// Four flows hold segments at every swap. Two of them close their gaps just before the swap
// write, so their re-injected frames can take the new stamp while packets deferred behind the
// drain keep the old one, and two close them only after the swap has drained, so their frames
// are held under one epoch and re-injected under the next. The swap must not wait for frames in
// the held region. Every frame is checked under the rule version of its stamp, and a held frame
// under the stamp of its re-injection.
int test_swap_held(const Options& options) {
  Bench bench(options.seed, options.watchdog, options.seconds);
  std::vector<std::string> texts;
  std::vector<mw::RuleSet> versions = swap_versions(bench.rng, texts);
  versions.push_back(versions[0]);
  mw_ref::H3Table h3 = mw_ref::read_h3_table(options.h3);
  std::vector<mwc::Image> images;
  for (const mw::RuleSet& version : versions) images.push_back(mwc::compile(version, h3, mwc::Options()));
  Checker checker(bench, content_config());
  checker.defer(versions);
  tb::DramLayout layout;
  bench.ring.size_log2 = 12;
  const int kSwaps = 3;
  const size_t kFlows = 16, kReorder = 4;
  try {
    if (!bring_up(bench, images[0], layout, 0)) return report(bench, options.test);
    int active = int(swap_status(bench) >> 2) & 1;
    bench.program(images[1].writes, active ^ 1);
    uint64_t swaps_before = bench.counter(88);

    std::vector<Sender> flows(kFlows);
    std::vector<std::string> carry(kFlows);
    for (size_t i = 0; i < kFlows; i++) {
      flows[i].sport = uint16_t(45000 + i);
      flows[i].seq = uint32_t(bench.rng());
      checker.send(flows[i].frame("", 0x02));
    }
    auto segment = [&](size_t i) { return flows[i].frame(swap_payload(bench.rng, texts, carry[i])); };
    auto in_order = [&](int count) {
      for (int n = 0; n < count; n++) checker.send(segment(kReorder + bench.rng() % (kFlows - kReorder)));
    };

    // the gap closer is built first and kept back, one to three later segments are held
    std::vector<std::vector<uint8_t>> closer(kReorder);
    auto hold = [&](size_t i) {
      closer[i] = segment(i);
      int count = 1 + int(bench.rng() % 3);
      for (int n = 0; n < count; n++) checker.send(segment(i));
    };
    auto close = [&](size_t i, int followers) {
      checker.send(closer[i]);
      for (int n = 0; n < followers; n++) checker.send(segment(i));
    };
    auto quiet = [&](uint64_t cycles) {
      if (!bench.wait_for([&]() { return bench.mac.idle(); }, 400000)) checker.fail("the MAC queue did not empty");
      bench.run(cycles);
    };
    auto still_held = [&]() { return int64_t(bench.counter(55)) - int64_t(bench.counter(57)); };

    bench.mac.mode = tb::Mac::Mode::kLineRate;
    uint64_t held_at_swaps = 0;
    for (int round = 1; round <= kSwaps; round++) {
      in_order(120);
      for (int group = 0; group < 6; group++) {
        size_t i = bench.rng() % kReorder;
        hold(i);
        in_order(5);
        close(i, 0);
        in_order(5);
      }
      for (size_t i = 0; i < kReorder; i++) hold(i);
      in_order(40);
      quiet(3000);

      // two drains start as the swap is written, with packets deferred behind them
      close(0, 3);
      close(1, 3);
      quiet(0);
      bench.write(tb::reg::kControl, 1);
      if ((bench.read(tb::reg::kEpoch) & 0xFF) != uint32_t(round))
        checker.fail("EPOCH is not " + std::to_string(round) + " after swap " + std::to_string(round));
      uint64_t start = bench.cycle();
      while ((swap_status(bench) & 2) && bench.cycle() - start < 400000) bench.run(32);
      if (swap_status(bench) & 2) checker.fail("SWAP_PENDING did not clear within 400,000 cycles of swap " + std::to_string(round));
      int64_t held = still_held();
      held_at_swaps += uint64_t(std::max<int64_t>(held, 0));
      if (held < 2)
        checker.fail("swap " + std::to_string(round) + " drained with " + std::to_string(held) +
                     " frames held, and flows 2 and 3 should still hold theirs");
      if (!(bench.read(tb::reg::kIrqStatus) & 4)) checker.fail("IRQ_STATUS bit 2 is not set after swap " + std::to_string(round));
      bench.write(tb::reg::kIrqStatus, 4);
      if (((swap_status(bench) >> 2) & 1) != (uint32_t(round & 1) ^ uint32_t(active)))
        checker.fail("ACTIVE_BANK does not follow EPOCH after swap " + std::to_string(round));

      // held under the old epoch, re-injected under the new one
      close(2, 2);
      close(3, 2);
      in_order(40);
      if (round < kSwaps) bench.program(images[size_t(round + 1)].writes, int(uint32_t(round - 1) & 1) ^ active);
    }
    in_order(60);
    settle(bench, checker, 2000000);
    uint64_t swaps = bench.counter(88) - swaps_before;
    if (swaps != uint64_t(kSwaps))
      checker.fail("CSR_SWAP counted " + std::to_string(swaps) + ", expected " + std::to_string(kSwaps));
    if (still_held() != 0) checker.fail(std::to_string(still_held()) + " frames are still held at the end");
    finish_checks(bench, checker);
    if (checker.versions_stamped() != size_t(kSwaps))
      checker.fail("the frames show " + std::to_string(checker.versions_stamped()) + " swaps, expected " + std::to_string(kSwaps));
    if (checker.held_across() == 0) checker.fail("no held frame was re-injected under another epoch than its first stamp");
    printf("RESULT swap_held_frames %lu frames\n", (unsigned long)checker.sent());
    printf("RESULT swap_held_across %lu frames\n", (unsigned long)checker.held_across());
    printf("RESULT swap_held_released_across %lu frames\n", (unsigned long)checker.reinjected_across());
    printf("RESULT swap_held_at_swaps %lu frames\n", (unsigned long)held_at_swaps);
  } catch (const std::exception& e) {
    checker.fail(std::string("stopped: ") + e.what());
  }
  return report(bench, options.test);
}
