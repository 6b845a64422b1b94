// Directed case file interpreter
#include <cstdio>
#include <fstream>
#include <sstream>

#include "tb_harness.h"

namespace tb {

namespace {

struct Line {
  std::vector<std::string> words;
  std::map<std::string, std::string> options;
  int number = 0;
};

bool split(const std::string& text, int number, Line* line) {
  std::string body = text.substr(0, text.find('#'));
  std::istringstream in(body);
  std::string word;
  line->words.clear();
  line->options.clear();
  line->number = number;
  while (in >> word) {
    static const char* const flags[] = {"crc", "nolast", "nowait", "badrecip", "near"};
    bool flag = false;
    for (const char* name : flags) flag = flag || word == name;
    size_t eq = word.find('=');
    if (flag)
      line->options[word] = "1";
    else if (eq != std::string::npos)
      line->options[word.substr(0, eq)] = word.substr(eq + 1);
    else
      line->words.push_back(word);
  }
  return !line->words.empty();
}

uint64_t number_of(const std::string& text) { return std::stoull(text, nullptr, 0); }

class Interpreter {
 public:
  explicit Interpreter(Harness& h) : h_(h) {}
  bool run(const std::string& path);

 private:
  void fail(const Line& line, const std::string& what) {
    h_.error("case line " + std::to_string(line.number) + ": " + what);
  }
  std::string opt(const Line& line, const char* key, const char* fallback = "") {
    auto it = line.options.find(key);
    return it == line.options.end() ? std::string(fallback) : it->second;
  }
  bool has(const Line& line, const char* key) { return line.options.count(key) != 0; }
  int64_t price(const Line& line, const std::string& text) {
    int64_t value = 0;
    if (!bw::parse_price(text, &value)) fail(line, "bad price " + text);
    return value;
  }
  uint64_t coid(const std::string& text) {
    if (!text.empty() && (text[0] >= '0' && text[0] <= '9')) return number_of(text);
    auto it = names_.find(text);
    if (it != names_.end()) return it->second;
    uint64_t value = h_.new_coid();
    names_[text] = value;
    return value;
  }
  Fault fault_of(const Line& line);
  void record(const Line& line, bw::RecordFields fields);
  void command(const Line& line);
  void command_at(const Line& line, int instrument, int code, bool wait_done);
  void expect(const Line& line);
  void expect_msg(const Line& line);
  void execute(const Line& line);

  Harness& h_;
  std::map<std::string, uint64_t> names_;
  std::map<int, bw::InstrSetup> setups_;
  size_t mark_ = 0;
  int next_gap_ = 0;
  uint64_t next_not_before_ = 0;
  uint64_t target_end_ = 0;
  bool random_staged_ = false;
};

Fault Interpreter::fault_of(const Line& line) {
  Fault f;
  if (has(line, "crc")) f.bad_crc = true;
  if (has(line, "flip")) f.flip_bit = int(number_of(opt(line, "flip")));
  if (has(line, "beats")) f.beats = int(number_of(opt(line, "beats")));
  if (has(line, "nolast")) f.no_last = true;
  if (has(line, "tuser")) f.user_beat = int(number_of(opt(line, "tuser")));
  if (has(line, "keep")) {
    std::string k = opt(line, "keep");
    size_t colon = k.find(':');
    f.keep_beat = int(number_of(k.substr(0, colon)));
    f.keep_mask = uint8_t(number_of(k.substr(colon + 1)));
  }
  return f;
}

void Interpreter::record(const Line& line, bw::RecordFields f) {
  // Framing, session-range and kind faults consume no sequence number
  int session_field = has(line, "session") ? int(number_of(opt(line, "session"))) : f.session;
  int kind_field = has(line, "kind") ? int(number_of(opt(line, "kind"))) : f.kind;
  bool consumes = !(has(line, "crc") || has(line, "flip") || has(line, "beats") || has(line, "nolast") ||
                    has(line, "tuser") || has(line, "keep") || session_field >= bw::kSessions || kind_field < 1 ||
                    kind_field > bw::KIND_RESYNC);
  if (has(line, "seq")) {
    std::string s = opt(line, "seq");
    if (s[0] == '+' || s[0] == '-') {
      f.seq = uint32_t(int64_t(h_.peek_seq(f.session)) + std::stoll(s));
    } else {
      f.seq = uint32_t(number_of(s));
    }
  } else if (f.kind != bw::KIND_RESYNC && f.session < bw::kSessions) {
    f.seq = consumes ? h_.next_seq(f.session) : h_.peek_seq(f.session);
  }
  if (has(line, "kind")) f.kind = int(number_of(opt(line, "kind")));
  if (has(line, "side")) f.side = int(number_of(opt(line, "side")));
  if (has(line, "otype")) f.otype = int(number_of(opt(line, "otype")));
  if (has(line, "session")) f.session = int(number_of(opt(line, "session")));
  if (has(line, "instr")) f.instrument = int(number_of(opt(line, "instr")));
  if (has(line, "price")) f.price = price(line, opt(line, "price"));
  if (has(line, "rawprice")) f.price = int64_t(number_of(opt(line, "rawprice")));
  if (has(line, "qty")) f.qty = uint32_t(number_of(opt(line, "qty")));
  if (has(line, "disp")) f.disp = uint32_t(number_of(opt(line, "disp")));
  if (has(line, "coid")) f.coid = coid(opt(line, "coid"));
  Frame frame = h_.make_frame(f, fault_of(line));
  if (has(line, "reserved")) {
    // Set one reserved byte and reseal, so the fault is the field itself
    std::string r = opt(line, "reserved");
    size_t colon = r.find(':');
    uint8_t bytes[bw::kRecordBytes];
    bw::build_record(f, bytes);
    bytes[number_of(r.substr(0, colon))] = uint8_t(number_of(r.substr(colon + 1)));
    bw::seal_record(bytes);
    frame.beats = bw::record_to_beats(bytes);
  }
  frame.gap_before = next_gap_;
  frame.not_before = next_not_before_;
  next_gap_ = 0;
  next_not_before_ = 0;
  h_.send(frame);
}

void Interpreter::command(const Line& line) {
  const std::string& verb = line.words[0];
  int instrument = int(number_of(line.words.at(1)));
  if (verb == "configure") {
    bw::InstrSetup s = bw::default_setup(price(line, opt(line, "ref", "100.00")));
    if (has(line, "tick")) {
      s.tiers[0].tick_size = uint32_t(price(line, opt(line, "tick")));
      s.tiers[0].recip = bw::tick_recip(s.tiers[0].tick_size);
    }
    if (has(line, "lot")) s.lot_size = uint32_t(number_of(opt(line, "lot")));
    if (has(line, "maxprice")) s.max_price = price(line, opt(line, "maxprice"));
    if (has(line, "collar")) {
      std::string c = opt(line, "collar");
      s.collar_low = int(number_of(c.substr(0, c.find(':'))));
      s.collar_high = int(number_of(c.substr(c.find(':') + 1)));
    }
    if (has(line, "ext")) {
      std::string e = opt(line, "ext");
      s.ext_step = int(number_of(e.substr(0, e.find(':'))));
      s.ext_max = int(number_of(e.substr(e.find(':') + 1)));
    }
    if (has(line, "extdur")) s.ext_duration = number_of(opt(line, "extdur"));
    if (has(line, "tiers")) {
      // lower/tick/base;lower/tick/base
      std::string t = opt(line, "tiers");
      std::istringstream in(t);
      std::string part;
      int n = 0;
      while (std::getline(in, part, ';') && n < bw::kTiers) {
        size_t a = part.find('/');
        size_t b = part.find('/', a + 1);
        s.tiers[n].lower = price(line, part.substr(0, a));
        s.tiers[n].tick_size = uint32_t(price(line, part.substr(a + 1, b - a - 1)));
        s.tiers[n].recip = bw::tick_recip(s.tiers[n].tick_size);
        s.tiers[n].base_tick = number_of(part.substr(b + 1));
        ++n;
      }
      s.tier_count = n;
    }
    if (has(line, "tiercount")) s.tier_count = int(number_of(opt(line, "tiercount")));
    if (has(line, "badrecip")) s.tiers[0].recip += 1;
    setups_[instrument] = s;
    h_.stage(s);
    // Stage the random end only when asked or when an earlier configure left it set
    uint64_t window = number_of(opt(line, "window", "0"));
    uint32_t seed = uint32_t(number_of(opt(line, "seed", "0")));
    if (window || seed || random_staged_) {
      h_.apb_write(bw::REG_RANDOM_WINDOW, uint32_t(window));
      h_.apb_write(bw::REG_RANDOM_WINDOW + 4, uint32_t(window >> 32));
      h_.apb_write(bw::REG_RANDOM_SEED, seed);
      random_staged_ = window || seed;
    }
    command_at(line, instrument, bw::CMD_CONFIGURE, true);
  } else if (verb == "open") {
    bw::InstrSetup s = setups_.count(instrument) ? setups_[instrument] : bw::default_setup(100 * bw::kPriceScale);
    std::string end = opt(line, "end", "+1000000");
    s.end = (end[0] == '+') ? h_.now() + number_of(end.substr(1)) : number_of(end);
    if (has(line, "ref")) s.ref_price = price(line, opt(line, "ref"));
    setups_[instrument] = s;
    h_.stage(s);
    command_at(line, instrument, bw::CMD_OPEN, !has(line, "nowait"));
  } else if (verb == "close") {
    command_at(line, instrument, bw::CMD_CLOSE, !has(line, "nowait"));
  }
}

// A command marked near may be written close to its instrument's end
void Interpreter::command_at(const Line& line, int instrument, int code, bool wait_done) {
  h_.allow_near_end(has(line, "near"));
  h_.command(instrument, code, wait_done && !has(line, "near"));
  h_.allow_near_end(false);
}

void Interpreter::expect(const Line& line) {
  const std::string& what = line.words.at(1);
  const auto& seen = h_.seen();
  if (what == "auction" || what == "extension") {
    int instrument = int(number_of(line.words.at(2)));
    int type = what == "auction" ? bw::MSG_AUCTION : bw::MSG_EXTENSION;
    const bw::Msg* found = nullptr;
    for (size_t i = mark_; i < seen.size(); ++i)
      if (seen[i].msg[0] == type && (seen[i].msg[4] | (seen[i].msg[5] << 8)) == instrument) found = &seen[i].msg;
    if (!found) {
      fail(line, "no " + what + " message for instrument " + std::to_string(instrument));
      return;
    }
    const bw::Msg& m = *found;
    if (has(line, "index") && bw::msg_u32(m, 12) != number_of(opt(line, "index")))
      fail(line, "band index " + std::to_string(bw::msg_u32(m, 12)));
    if (has(line, "count") && bw::msg_u32(m, 12) != number_of(opt(line, "count")))
      fail(line, "extension count " + std::to_string(bw::msg_u32(m, 12)));
    if (has(line, "volume") && bw::msg_u64(m, 16) != number_of(opt(line, "volume")))
      fail(line, "volume " + std::to_string(bw::msg_u64(m, 16)));
    if (has(line, "collar")) {
      std::string c = opt(line, "collar");
      uint64_t want = number_of(c.substr(0, c.find(':'))) | (number_of(c.substr(c.find(':') + 1)) << 16);
      if ((bw::msg_u64(m, 16) & 0x7FF07FFu) != want) fail(line, "collar word " + std::to_string(bw::msg_u64(m, 16)));
    }
    if (has(line, "cindex") && ((bw::msg_u64(m, 16) >> 32) & 0x7FF) != number_of(opt(line, "cindex")))
      fail(line, "candidate index " + std::to_string((bw::msg_u64(m, 16) >> 32) & 0x7FF));
    if (has(line, "price") && int64_t(bw::msg_u64(m, 24)) != price(line, opt(line, "price")))
      fail(line, "price " + bw::format_price(int64_t(bw::msg_u64(m, 24))));
    if (has(line, "flags") && m[2] != number_of(opt(line, "flags"))) fail(line, "code " + std::to_string(m[2]));
  } else if (what == "count") {
    // expect count TYPE[:CODE] N
    std::string t = line.words.at(2);
    int type = int(number_of(t.substr(0, t.find(':'))));
    int code = t.find(':') == std::string::npos ? -1 : int(number_of(t.substr(t.find(':') + 1)));
    uint64_t want = number_of(line.words.at(3));
    uint64_t count = 0;
    for (size_t i = mark_; i < seen.size(); ++i)
      if (seen[i].msg[0] == type && (code < 0 || seen[i].msg[2] == code)) ++count;
    if (count != want) fail(line, "counted " + std::to_string(count) + " messages of " + t + ", expected " +
                                      std::to_string(want));
  } else if (what == "msg") {
    expect_msg(line);
  } else if (what == "none") {
    // expect none TYPE I: no message of TYPE for the instrument since the mark
    int type = int(number_of(line.words.at(2)));
    int instrument = int(number_of(line.words.at(3)));
    for (size_t i = mark_; i < seen.size(); ++i)
      if (seen[i].msg[0] == type && (seen[i].msg[4] | (seen[i].msg[5] << 8)) == instrument)
        fail(line, "unexpected " + bw::describe_msg(seen[i].msg));
  } else if (what == "draws") {
    // expect draws N: the model made N draws and every draw message matched
    uint64_t want = number_of(line.words.at(2));
    if (h_.model().draws_made() != want || h_.model().draws_matched() != want)
      fail(line, std::to_string(h_.model().draws_made()) + " draws, " + std::to_string(h_.model().draws_matched()) +
                     " matched");
  } else if (what == "version") {
    int instrument = int(number_of(line.words.at(2)));
    if (h_.model().book_version(instrument) != number_of(line.words.at(3)))
      fail(line, "book version " + std::to_string(h_.model().book_version(instrument)));
  } else if (what == "phase") {
    int instrument = int(number_of(line.words.at(2)));
    uint32_t want = uint32_t(number_of(line.words.at(3)));
    h_.apb_write(bw::REG_PHASE_SELECT, uint32_t(instrument));
    uint32_t value = h_.apb_read(bw::REG_PHASE);
    if ((value & 7) != want) fail(line, "PHASE reads " + std::to_string(value & 7));
  } else if (what == "stamp") {
    // expect stamp DELTA I: the last record landed at the instrument's end plus DELTA
    int64_t delta = std::stoll(line.words.at(2));
    int instrument = int(number_of(line.words.at(3)));
    (void)instrument;
    int64_t got = int64_t(h_.last_stamps.empty() ? 0 : h_.last_stamps.back());
    int64_t want = int64_t(target_end_) + delta;
    if (got != want) fail(line, "record stamped " + std::to_string(got) + ", aimed at " + std::to_string(want));
  } else if (what == "reg") {
    uint32_t addr = uint32_t(number_of(line.words.at(2)));
    uint32_t want = uint32_t(number_of(line.words.at(3)));
    uint32_t mask = has(line, "mask") ? uint32_t(number_of(opt(line, "mask"))) : 0xFFFFFFFFu;
    uint32_t value = h_.apb_read(addr);
    if ((value & mask) != want) fail(line, "register reads " + std::to_string(value));
  } else if (what == "order") {
    // expect order TYPE COID... : messages of TYPE appear in this coid order
    int type = int(number_of(line.words.at(2)));
    std::vector<uint64_t> want;
    for (size_t i = 3; i < line.words.size(); ++i) want.push_back(coid(line.words[i]));
    std::vector<uint64_t> got;
    int side = has(line, "side") ? int(number_of(opt(line, "side"))) : -1;
    int instrument = has(line, "instr") ? int(number_of(opt(line, "instr"))) : -1;
    for (size_t i = mark_; i < seen.size(); ++i)
      if (seen[i].msg[0] == type && (side < 0 || (seen[i].msg[3] & 1) == side) &&
          (instrument < 0 || (seen[i].msg[4] | (seen[i].msg[5] << 8)) == instrument))
        got.push_back(bw::msg_u64(seen[i].msg, 16));
    if (got != want) fail(line, "messages of type " + std::to_string(type) + " in another order");
  } else {
    fail(line, "unknown expectation " + what);
  }
}

// expect msg TYPE[:CODE] NAME [nth=K] field=value...: the K-th such message of the order since the mark
void Interpreter::expect_msg(const Line& line) {
  const auto& seen = h_.seen();
  std::string t = line.words.at(2);
  int type = int(number_of(t.substr(0, t.find(':'))));
  int code = t.find(':') == std::string::npos ? -1 : int(number_of(t.substr(t.find(':') + 1)));
  uint64_t id = coid(line.words.at(3));
  size_t nth = has(line, "nth") ? size_t(number_of(opt(line, "nth"))) : 1;
  const bw::Msg* found = nullptr;
  size_t count = 0;
  for (size_t i = mark_; i < seen.size() && !found; ++i)
    if (seen[i].msg[0] == type && (code < 0 || seen[i].msg[2] == code) && bw::msg_u64(seen[i].msg, 16) == id &&
        ++count == nth)
      found = &seen[i].msg;
  if (!found) {
    fail(line, "no message " + t + " number " + std::to_string(nth) + " for " + line.words.at(3));
    return;
  }
  const bw::Msg& m = *found;
  auto field = [&](const char* key, uint64_t got) {
    if (has(line, key) && got != number_of(opt(line, key)))
      fail(line, std::string(key) + " is " + std::to_string(got) + " in " + bw::describe_msg(m));
  };
  field("code", m[2]);
  field("sidetype", m[3]);
  field("session", m[6]);
  field("word", bw::msg_u32(m, 12));
  field("qty", bw::msg_u32(m, 24));
  field("kept", m[28] & 1);
  field("tail", bw::msg_u64(m, 24));
  if (has(line, "price") && int64_t(bw::msg_u64(m, 24)) != price(line, opt(line, "price")))
    fail(line, "price " + bw::format_price(int64_t(bw::msg_u64(m, 24))));
}

void Interpreter::execute(const Line& line) {
  const std::string& verb = line.words[0];
  if (verb == "repeat") {
    Line inner = line;
    inner.words.erase(inner.words.begin(), inner.words.begin() + 2);
    uint64_t times = number_of(line.words.at(1));
    for (uint64_t i = 0; i < times; ++i) execute(inner);
    return;
  }
  auto side_of = [&](const std::string& s) { return s == "sell" ? 1 : 0; };
  if (verb == "configure" || verb == "open" || verb == "close") {
    command(line);
  } else if (verb == "add" || verb == "modify") {
    // add I S buy|sell limit PRICE QTY | add I S buy|sell market QTY
    bw::RecordFields f;
    f.kind = verb == "add" ? bw::KIND_ADD : bw::KIND_MODIFY;
    f.instrument = int(number_of(line.words.at(1)));
    f.session = int(number_of(line.words.at(2)));
    f.side = side_of(line.words.at(3));
    f.otype = line.words.at(4) == "market" ? 1 : 0;
    size_t at = 5;
    if (!f.otype) f.price = price(line, line.words.at(at++));
    f.qty = uint32_t(number_of(line.words.at(at)));
    f.coid = h_.new_coid();
    record(line, f);
  } else if (verb == "ladder") {
    // ladder I S buy|sell START STEP COUNT QTY: one limit order at each of COUNT prices
    int64_t start = price(line, line.words.at(4));
    int64_t step = price(line, line.words.at(5));
    uint64_t count = number_of(line.words.at(6));
    for (uint64_t k = 0; k < count; ++k) {
      bw::RecordFields f;
      f.kind = bw::KIND_ADD;
      f.instrument = int(number_of(line.words.at(1)));
      f.session = int(number_of(line.words.at(2)));
      f.side = side_of(line.words.at(3));
      f.price = start + int64_t(k) * step;
      f.qty = uint32_t(number_of(line.words.at(7)));
      f.coid = h_.new_coid();
      record(line, f);
    }
  } else if (verb == "cancel") {
    bw::RecordFields f;
    f.kind = bw::KIND_CANCEL;
    f.instrument = int(number_of(line.words.at(1)));
    f.session = int(number_of(line.words.at(2)));
    f.coid = coid(line.words.at(3));
    record(line, f);
  } else if (verb == "resync") {
    bw::RecordFields f;
    f.kind = bw::KIND_RESYNC;
    f.session = int(number_of(line.words.at(1)));
    f.seq = uint32_t(number_of(line.words.at(2)));
    h_.set_seq(f.session, f.seq + 1);
    record(line, f);
  } else if (verb == "raw") {
    bw::RecordFields f;
    f.coid = h_.new_coid();
    record(line, f);
  } else if (verb == "gap") {
    next_gap_ = int(number_of(line.words.at(1)));
  } else if (verb == "at_end") {
    // The next record's last beat is aimed at the end plus a delta
    int instrument = int(number_of(line.words.at(1)));
    int64_t delta = std::stoll(line.words.at(2));
    target_end_ = h_.model().end_time(instrument);
    int64_t first = int64_t(target_end_) + delta - int64_t(h_.tod_step()) * (bw::kRecordBeats - 1);
    next_not_before_ = uint64_t(first);
  } else if (verb == "wait") {
    h_.run(number_of(line.words.at(1)));
  } else if (verb == "wait_end") {
    int instrument = int(number_of(line.words.at(1)));
    int64_t delta = line.words.size() > 2 ? std::stoll(line.words[2]) : 0;
    uint64_t target = uint64_t(int64_t(h_.model().end_time(instrument)) + delta);
    while (h_.now() < target) h_.tick();
  } else if (verb == "sync") {
    h_.wait_ingress_idle();
  } else if (verb == "drain") {
    h_.drain();
  } else if (verb == "mark") {
    mark_ = h_.seen().size();
  } else if (verb == "expect") {
    expect(line);
  } else if (verb == "check_regs") {
    h_.check_registers();
  } else if (verb == "ingress") {
    if (line.words.at(1) == "full")
      h_.set_ingress(0.0, 0.0);
    else
      h_.set_ingress(std::stod(line.words.at(2)), std::stod(line.words.at(3)));
  } else if (verb == "egress") {
    const std::string& mode = line.words.at(1);
    if (mode == "ready") h_.set_egress(EGRESS_READY);
    if (mode == "block") h_.set_egress(EGRESS_BLOCK);
    if (mode == "random") h_.set_egress(EGRESS_RANDOM, std::stod(line.words.at(2)));
    if (mode == "bursts")
      h_.set_egress(EGRESS_BURSTS, 1.0, int(number_of(line.words.at(2))), int(number_of(line.words.at(3))));
  } else if (verb == "write") {
    h_.apb_write(uint32_t(number_of(line.words.at(1))), uint32_t(number_of(line.words.at(2))),
                 has(line, "strb") ? uint32_t(number_of(opt(line, "strb"))) : 0xFu);
  } else if (verb == "read") {
    uint32_t addr = uint32_t(number_of(line.words.at(1)));
    if (!h_.read_check(addr, "register")) return;
    h_.apb_read(addr);
  } else if (verb == "cmd") {
    // Raw CMD write, checked for pslverr by the model
    h_.wait_command_idle();
    h_.apb_write(bw::REG_CMD, uint32_t(number_of(line.words.at(1))));
  } else if (verb == "refused") {
    h_.apb_write_refused(uint32_t(number_of(line.words.at(1))), uint32_t(number_of(line.words.at(2))));
  } else if (verb == "tod_step") {
    h_.set_tod_step(number_of(line.words.at(1)));
  } else if (verb == "size") {
    bool full = line.words.at(1) == "full";
    if (full != (h_.params().num_instruments == 128)) fail(line, "case needs the " + line.words.at(1) + " size");
  } else {
    fail(line, "unknown command " + verb);
  }
}

bool Interpreter::run(const std::string& path) {
  std::ifstream in(path);
  if (!in) {
    h_.error("cannot open case file " + path);
    return false;
  }
  std::string text;
  int number = 0;
  Line line;
  while (std::getline(in, text)) {
    ++number;
    if (!split(text, number, &line)) continue;
    execute(line);
  }
  const bw::Model& m = h_.model();
  if (m.free_commands())
    h_.note(std::to_string(m.free_commands()) + " commands written close to an end, " +
            std::to_string(m.free_commands_after()) + " of them applied after it");
  if (m.draws_made())
    h_.note(std::to_string(m.draws_made()) + " random-end draws, " + std::to_string(m.draws_matched()) + " matched");
  return true;
}

}  // namespace

bool run_case_file(Harness& h, const std::string& path) {
  Interpreter interpreter(h);
  return interpreter.run(path);
}

}  // namespace tb
