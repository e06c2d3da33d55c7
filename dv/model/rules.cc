// Rule-set text reader
#include <arpa/inet.h>

#include <fstream>
#include <sstream>
#include <stdexcept>

#include "mw_model.h"

namespace mw {

namespace {

Address parse_address(const std::string& text, const std::string& where) {
  Address address{};
  if (inet_pton(AF_INET6, text.c_str(), address.data()) != 1) throw std::runtime_error(where + ": bad address " + text);
  return address;
}

void parse_prefix(const std::string& text, Address& address, int& length, const std::string& where) {
  size_t slash = text.find('/');
  if (slash == std::string::npos) throw std::runtime_error(where + ": prefix without length " + text);
  address = parse_address(text.substr(0, slash), where);
  length = std::stoi(text.substr(slash + 1));
  if (length < 0 || length > 128) throw std::runtime_error(where + ": bad prefix length " + text);
}

void parse_range(const std::string& text, uint16_t& low, uint16_t& high) {
  size_t dash = text.find('-');
  low = uint16_t(std::stoul(text.substr(0, dash)));
  high = uint16_t(std::stoul(text.substr(dash + 1)));
}

std::vector<uint8_t> parse_hex(const std::string& text, const std::string& where) {
  if (text.size() % 2) throw std::runtime_error(where + ": odd hex string");
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i < text.size(); i += 2) bytes.push_back(uint8_t(std::stoul(text.substr(i, 2), nullptr, 16)));
  return bytes;
}

}  // namespace

bool ContentRef::positional() const {
  return offset != kUnset || depth != kUnset || distance != kUnset || within != kUnset;
}

uint8_t parse_action(const std::string& text) {
  uint8_t action = 0;
  std::stringstream words(text);
  std::string word;
  bool base = false;
  while (std::getline(words, word, '+')) {
    if (word == "pass" || word == "drop" || word == "block") {
      if (base) throw std::runtime_error("two verdicts in action " + text);
      base = true;
      action |= word == "drop" ? kVerdictDrop : word == "block" ? kVerdictBlock : kVerdictPass;
    } else if (word == "alert") {
      action |= kActionAlert;
    } else if (word == "mirror") {
      action |= kActionMirror;
    } else {
      throw std::runtime_error("unknown action " + text);
    }
  }
  if (!base) throw std::runtime_error("action without pass, drop or block: " + text);
  return action;
}

RuleSet read_rules(const std::string& path) {
  std::ifstream source(path);
  if (!source) throw std::runtime_error("cannot open " + path);
  RuleSet rules;
  std::string line;
  int number = 0;
  while (std::getline(source, line)) {
    number++;
    std::string where = path + ":" + std::to_string(number);
    std::stringstream words(line);
    std::string kind;
    if (!(words >> kind) || kind[0] == '#') continue;
    if (kind == "content") {
      Content c;
      std::string cases, hex;
      words >> c.id >> cases >> c.anchor_class >> hex;
      if (!words || (cases != "c" && cases != "i")) throw std::runtime_error(where + ": bad content");
      c.nocase = cases == "i";
      c.bytes = parse_hex(hex, where);
      if (c.bytes.empty()) throw std::runtime_error(where + ": empty content");
      rules.contents[c.id] = c;
    } else if (kind == "header") {
      HeaderRule h;
      std::string src, dst, sport, dport, proto, flags;
      words >> h.id >> h.group >> src >> dst >> sport >> dport >> proto >> flags;
      if (!words) throw std::runtime_error(where + ": bad header rule");
      parse_prefix(src, h.src, h.src_len, where);
      parse_prefix(dst, h.dst, h.dst_len, where);
      parse_range(sport, h.sport_low, h.sport_high);
      parse_range(dport, h.dport_low, h.dport_high);
      h.proto = proto == "*" ? -1 : std::stoi(proto);
      size_t slash = flags.find('/');
      h.flags = uint8_t(std::stoul(flags.substr(0, slash), nullptr, 16));
      h.flags_mask = uint8_t(std::stoul(flags.substr(slash + 1), nullptr, 16));
      rules.headers[h.id] = h;
    } else if (kind == "rule") {
      Rule r;
      std::string action, reference;
      words >> r.id >> action >> r.header;
      if (!words) throw std::runtime_error(where + ": bad rule");
      r.action = parse_action(action);
      while (words >> reference) {
        ContentRef ref;
        std::stringstream parts(reference);
        std::string part;
        std::getline(parts, part, ',');
        ref.content = uint32_t(std::stoul(part));
        while (std::getline(parts, part, ',')) {
          size_t equals = part.find('=');
          std::string name = part.substr(0, equals);
          int64_t value = std::stoll(part.substr(equals + 1));
          if (name == "offset") ref.offset = value;
          else if (name == "depth") ref.depth = value;
          else if (name == "distance") ref.distance = value;
          else if (name == "within") ref.within = value;
          else throw std::runtime_error(where + ": unknown modifier " + name);
        }
        r.contents.push_back(ref);
      }
      rules.rules[r.id] = r;
    } else {
      throw std::runtime_error(where + ": unknown record " + kind);
    }
  }

  for (const auto& [id, rule] : rules.rules) {
    if (!rules.headers.count(rule.header)) throw std::runtime_error(path + ": rule " + std::to_string(id) + " names a missing header rule");
    for (const auto& ref : rule.contents)
      if (!rules.contents.count(ref.content))
        throw std::runtime_error(path + ": rule " + std::to_string(id) + " names a missing content");
  }
  return rules;
}

}  // namespace mw
