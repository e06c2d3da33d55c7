// Command-line driver of the reference model
#include <cstdio>
#include <exception>
#include <string>

#include "mw_model.h"

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: mw_model reasm [options] PCAP    reassembled TCP streams in hex\n"
               "       mw_model run [options] PCAP      one line per frame, then counters\n"
               "options: --rules FILE  --fail-closed MASK  --parse-drop  --chains  --anchor-in-segment\n"
               "         --modifiers  --hold  --quiet\n");
}

std::string hex(const std::vector<uint8_t>& bytes) {
  static const char digits[] = "0123456789abcdef";
  std::string text;
  text.reserve(bytes.size() * 2);
  for (uint8_t b : bytes) {
    text += digits[b >> 4];
    text += digits[b & 15];
  }
  return text;
}

std::string action_text(uint8_t action) {
  static const char* verdicts[] = {"pass", "drop", "block", "verdict3"};
  std::string text = verdicts[action & mw::kVerdictMask];
  if (action & mw::kActionAlert) text += "+alert";
  if (action & mw::kActionMirror) text += "+mirror";
  return text;
}

struct Options {
  std::string rules;
  std::string pcap;
  mw::Config config;
  bool quiet = false;
};

// runs every frame through the model and checks the model's own invariants
int run(const Options& options, bool dump_streams) {
  mw::Model model(options.config);
  if (!options.rules.empty()) model.load_rules(mw::read_rules(options.rules));
  const mw::RuleSet& rules = model.rules();

  auto records = mw::read_pcap(options.pcap);
  std::vector<mw::Outcome> outcomes;
  for (const auto& record : records) {
    outcomes.push_back(model.packet(record.frame.data(), record.frame.size()));
    for (const auto& again : model.released()) outcomes.push_back(again);
  }
  // segments still held at the end are decided as a hold timeout decides them
  if (options.config.hold_segments) {
    model.config().hold_timeout = 1;
    model.advance(uint64_t(1) << 40);
    for (const auto& again : model.released()) outcomes.push_back(again);
  }

  int errors = 0;
  for (const auto& out : outcomes) {
    const auto& frame = records[out.packet].frame;
    if (out.dropped == (out.reason == mw::Reason::kNone)) {
      std::fprintf(stderr, "packet %llu: drop without a reason\n", (unsigned long long)out.packet);
      errors++;
    }

    // datagram matches are checked against the datagram itself
    mw::Parsed parsed = mw::parse_frame(frame.data(), frame.size(), options.config);
    for (const auto& m : out.matches) {
      if (parsed.key.proto != 17) continue;
      bool inside = m.start + m.length <= parsed.payload_length;
      if (!inside || !mw::content_equal(rules.contents.at(m.content), frame.data() + parsed.payload_offset + m.start,
                                        m.length)) {
        std::fprintf(stderr, "packet %llu: match of %u at %llu does not hold\n", (unsigned long long)out.packet,
                     m.content, (unsigned long long)m.start);
        errors++;
      }
    }

    if (dump_streams || options.quiet) continue;
    std::printf("packet %llu %s", (unsigned long long)out.packet, out.held ? "held" : out.dropped ? "drop" : "pass");
    if (out.reinjected) std::printf(" reinjected");
    if (out.has_flow) {
      const auto& k = parsed.key;
      std::string text = k.text();
      for (char& ch : text)
        if (ch == ' ') ch = ',';
      std::printf(" flow=%s", text.c_str());
    }
    if (out.dropped) std::printf(" reason=%s", mw::reason_name(out.reason));
    if (out.actions) std::printf(" action=%s", action_text(out.actions).c_str());
    if (out.scanned) std::printf(" stream=%llu+%u", (unsigned long long)out.stream_start, out.new_bytes);
    if (out.discontinuity) std::printf(" discontinuity");
    for (const auto& m : out.matches)
      std::printf(" match=%u@%llu+%u", m.content, (unsigned long long)m.start, m.length);
    for (uint32_t r : out.rules) std::printf(" rule=%u", r);
    for (uint32_t h : out.header_only) std::printf(" header=%u", h);
    if (out.has_alert)
      std::printf(" alert=%s%u", out.alert.header_only ? "header:" : "", out.alert.rule);
    std::printf("\n");
  }

  // every match has its bytes at its stream offset, runs are in offset order
  for (const mw::Flow* flow : model.flows()) {
    if (!flow->tcp) continue;
    for (size_t i = 1; i < flow->runs.size(); i++) {
      if (flow->runs[i].start < flow->runs[i - 1].end()) {
        std::fprintf(stderr, "flow %s: run %zu starts inside the previous run\n", flow->key.text().c_str(), i);
        errors++;
      }
    }
    for (const auto& m : flow->matches) {
      std::vector<uint8_t> bytes;
      if (!mw::stream_bytes(*flow, m.start, m.length, bytes) ||
          !mw::content_equal(rules.contents.at(m.content), bytes.data(), bytes.size())) {
        std::fprintf(stderr, "flow %s: match of %u at %llu does not hold\n", flow->key.text().c_str(), m.content,
                     (unsigned long long)m.start);
        errors++;
      }
    }
  }

  // every frame is counted once by a verdict counter
  const auto& c = model.counters();
  uint64_t verdicts = c[mw::evt::kVdtPass] + c[mw::evt::kVdtDropRule] + c[mw::evt::kVdtDropBlocked] +
                      c[mw::evt::kVdtDropFrame] + c[mw::evt::kVdtDropParse] + c[mw::evt::kVdtDropFail] +
                      c[mw::evt::kVdtDropTcp];
  if (verdicts != c[mw::evt::kPrsFrame] || c[mw::evt::kPrsFrame] != records.size()) {
    std::fprintf(stderr, "verdict counters add up to %llu for %zu frames\n", (unsigned long long)verdicts,
                 records.size());
    errors++;
  }

  if (dump_streams) {
    for (const mw::Flow* flow : model.flows()) {
      if (!flow->tcp) continue;
      std::vector<uint8_t> all;
      for (const auto& r : flow->runs) all.insert(all.end(), r.bytes.begin(), r.bytes.end());
      std::printf("flow %s runs=%zu bytes=%zu %s\n", flow->key.text().c_str(), flow->runs.size(), all.size(),
                  hex(all).c_str());
    }
  } else {
    std::printf("counters");
    for (int i = 0; i < mw::evt::kCount; i++)
      if (mw::counter_modelled(i) && c[i]) std::printf(" %s=%llu", mw::counter_name(i), (unsigned long long)c[i]);
    std::printf("\n");
  }
  if (errors) std::fprintf(stderr, "mw_model: %d invariant errors\n", errors);
  return errors ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    usage();
    return 2;
  }
  std::string command = argv[1];
  Options options;
  for (int i = 2; i < argc; i++) {
    std::string word = argv[i];
    if (word == "--rules" && i + 1 < argc) {
      options.rules = argv[++i];
    } else if (word == "--fail-closed" && i + 1 < argc) {
      options.config.fail_closed_groups = uint16_t(std::stoul(argv[++i], nullptr, 0));
    } else if (word == "--parse-drop") {
      options.config.parse_error_drop = true;
    } else if (word == "--chains") {
      options.config.pending_chains = true;
    } else if (word == "--anchor-in-segment") {
      options.config.tail_anchors = false;
    } else if (word == "--modifiers") {
      options.config.apply_modifiers = true;
    } else if (word == "--hold") {
      options.config.hold_segments = true;
    } else if (word == "--quiet") {
      options.quiet = true;
    } else if (word[0] != '-' && options.pcap.empty()) {
      options.pcap = word;
    } else {
      usage();
      return 2;
    }
  }
  if (options.pcap.empty() || (command != "reasm" && command != "run")) {
    usage();
    return 2;
  }
  try {
    return run(options, command == "reasm");
  } catch (const std::exception& error) {
    std::fprintf(stderr, "mw_model: %s\n", error.what());
    return 2;
  }
}
