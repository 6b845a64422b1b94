// Cover point tallies
#include "tb_cover.h"

#include <cctype>
#include <cstdio>
#include <map>
#include <set>

#include "tb_harness.h"

namespace tb {

namespace {

struct InstrumentState {
  uint64_t scheduled_end = 0;
  bool drawn = false;
  const char* outcome = nullptr;
  bool exported = false;
};

struct CoverState {
  std::map<std::string, uint64_t> tally;
  const Harness* harness = nullptr;
  uint64_t messages = 0;
  uint64_t stall_cycles = 0;
  uint64_t gap_cycles = 0;
  bool oid_freed = false;
  bool lvl_freed = false;
  std::vector<InstrumentState> instruments;
  std::map<std::pair<int, uint64_t>, bool> iceberg_records;
  std::set<std::pair<int, uint64_t>> icebergs;
  // Order class of the latest add or modify of each key
  std::map<std::pair<int, uint64_t>, int> class_records;
};

CoverState& state() {
  static CoverState s;
  return s;
}

uint64_t field(const uint8_t* bytes, int width) {
  uint64_t value = 0;
  for (int i = width - 1; i >= 0; --i) value = (value << 8) | bytes[i];
  return value;
}

// Forget what belonged to the previous model after a reset
void restart(CoverState& s, const Harness& h) {
  s.harness = &h;
  s.stall_cycles = 0;
  s.gap_cycles = 0;
  s.oid_freed = false;
  s.lvl_freed = false;
  s.instruments.assign(size_t(h.params().num_instruments), InstrumentState());
  s.iceberg_records.clear();
  s.icebergs.clear();
  s.class_records.clear();
}

const char* const class_names[] = {"regular", "co", "io"};

// Class of a live order, -1 when the key is not live in the model
int live_class(const bw::Model& model, int session, uint64_t coid) {
  int handle = model.order_handle(session, coid);
  if (handle < 0) return -1;
  return model.order_view(handle).order_class;
}

bool io_resting(const bw::Model& model, int instrument) {
  if (instrument >= model.params().num_instruments) return false;
  return model.side_view(instrument, 0).io_in_band + model.side_view(instrument, 1).io_in_band > 0;
}

// Reasons that a modify's own fields or the book decide
const std::set<int> modify_reasons = {bw::RSN_QUANTITY,      bw::RSN_PRICE_RANGE,   bw::RSN_OFF_TICK,
                                      bw::RSN_LOT_SIZE,      bw::RSN_MODIFY_CHANGE, bw::RSN_UNKNOWN_ID,
                                      bw::RSN_LEVEL_TABLE_FULL};

const char* side_name(const bw::Msg& msg) { return (msg[3] & 1) ? "sell" : "buy"; }

}  // namespace

void cover_hit(const std::string& name, uint64_t count) { state().tally[name] += count; }

std::string cover_name(const std::string& group, const std::string& item, const std::string& what) {
  std::string name = group + "_" + item + "_" + what;
  for (char& c : name) c = c == ' ' ? '_' : char(std::tolower(static_cast<unsigned char>(c)));
  return name;
}

void cover_record(const std::vector<bw::Beat>& beats) {
  uint8_t bytes[bw::kRecordBytes] = {};
  for (size_t b = 0; b < beats.size() && b < size_t(bw::kRecordBeats); ++b)
    for (int i = 0; i < 8; ++i) bytes[8 * b + size_t(i)] = uint8_t(beats[b].data >> (8 * i));
  if (bytes[0] != bw::KIND_ADD && bytes[0] != bw::KIND_MODIFY) return;
  uint64_t qty = field(bytes + 32, 4);
  uint64_t disp = field(bytes + 36, 4);
  state().iceberg_records[{bytes[1], field(bytes + 16, 8)}] = disp != 0 && disp < qty;
  state().class_records[{bytes[1], field(bytes + 16, 8)}] = bytes[bw::kClassByte];
}

void cover_command(const bw::Model& model, uint32_t value) {
  int instrument = int(value & 0x7F);
  int code = int((value >> 8) & 3);
  if (code == 0 || instrument >= model.params().num_instruments) return;
  if (model.phase(instrument) == bw::PH_UNCROSS) cover_hit("command_held_uncross");
}

bool cover_match(Harness& h, const bw::Msg& msg, std::string* why) {
  CoverState& s = state();
  bw::Model& model = h.model();
  if (s.harness != &h || h.messages_seen != s.messages + 1) restart(s, h);
  s.messages = h.messages_seen;

  // Model state before the message
  int held = model.held_now();
  int oid_stash = model.oid_stash_used();
  int lvl_stash = model.lvl_stash_used();
  uint64_t draws = model.draws_matched();
  uint64_t after_end = model.free_commands_after();
  uint64_t interval_checks = model.ind().interval_checks();
  uint64_t stale = model.ind().stale_versions();
  bool work_running = model.work_running();
  bool purge_running = model.purge_running();
  int levels_live = model.levels_live();
  int level_entries = model.level_entries();
  const int msg_instrument = int(field(&msg[4], 2));
  const int msg_session = msg[1];
  const uint64_t msg_coid = field(&msg[16], 8);
  // The order a fill, purge or export names is live until its message is matched
  const int order_class = msg_session < bw::kSessions ? live_class(model, msg_session, msg_coid) : -1;
  bw::Model::Decision decision;
  bool io_before = false;
  if (msg[0] == bw::MSG_AUCTION || msg[0] == bw::MSG_EXTENSION || msg[0] == bw::MSG_INDICATIVE) {
    io_before = io_resting(model, msg_instrument);
    if (msg[0] == bw::MSG_AUCTION && msg_instrument < model.params().num_instruments)
      decision = model.decide(msg_instrument);
  }
  if (!model.match(msg, why)) return false;

  // Port activity since the previous message
  cover_hit("egress_stall_cycles", h.egress_stall_cycles - s.stall_cycles);
  cover_hit("ingress_gap_in_frame", h.ingress_gap_cycles - s.gap_cycles);
  s.stall_cycles = h.egress_stall_cycles;
  s.gap_cycles = h.ingress_gap_cycles;

  // Counters the model keeps
  cover_hit("command_after_end", model.free_commands_after() - after_end);
  cover_hit("ind_interval_pair", model.ind().interval_checks() - interval_checks);
  cover_hit("ind_stale_version", model.ind().stale_versions() - stale);
  bool replayed = model.held_now() < held;
  int oid_change = model.oid_stash_used() - oid_stash;
  int lvl_change = model.lvl_stash_used() - lvl_stash;
  if (oid_change < 0) s.oid_freed = true;
  if (lvl_change < 0) s.lvl_freed = true;

  const int type = msg[0];
  const int code = msg[2];
  const int instrument = int(field(&msg[4], 2));
  InstrumentState none;
  InstrumentState& ins = instrument < int(s.instruments.size()) ? s.instruments[size_t(instrument)] : none;
  const std::pair<int, uint64_t> key{msg[1], field(&msg[16], 8)};
  switch (type) {
    case bw::MSG_ACK:
      if (replayed) cover_hit("hold_replayed");
      if (code == bw::KIND_ADD || code == bw::KIND_MODIFY) {
        auto it = s.iceberg_records.find(key);
        if (it != s.iceberg_records.end() && it->second)
          s.icebergs.insert(key);
        else
          s.icebergs.erase(key);
      }
      if (code == bw::KIND_MODIFY) cover_hit((msg[28] & bw::kAckKept) ? "modify_kept" : "modify_moved");
      if (code == bw::KIND_ADD || code == bw::KIND_MODIFY) {
        auto it = s.class_records.find(key);
        int record_class = it == s.class_records.end() ? 0 : it->second;
        if (record_class == bw::CLASS_CO || record_class == bw::CLASS_IO) {
          cover_hit(std::string(code == bw::KIND_ADD ? "class_add_" : "class_modify_") + class_names[record_class]);
          if (replayed) cover_hit("class_held_replayed");
        }
      }
      if (model.level_entries() > level_entries && model.levels_live() == levels_live)
        cover_hit("level_beside_other_class");
      if (code == bw::KIND_ADD && oid_change > 0) {
        cover_hit("oid_chain_to_stash");
        if (s.oid_freed) cover_hit("oid_stash_reused");
        if (model.oid_stash_used() == bw::kStash) cover_hit("oid_stash_full");
      }
      if (lvl_change > 0) {
        cover_hit("level_in_stash");
        if (s.lvl_freed) cover_hit("level_stash_reused");
      }
      break;
    case bw::MSG_REJECT:
      cover_hit("reject_" + std::to_string(code));
      if (code == bw::RSN_HOLD_FULL) cover_hit("hold_full");
      if (replayed && code != bw::RSN_HOLD_FULL) {
        cover_hit("hold_replayed");
        if (ins.exported) cover_hit("held_reject_after_export");
      }
      if (msg[24] == bw::KIND_MODIFY && modify_reasons.count(code)) cover_hit("modify_reject_" + std::to_string(code));
      if (code == bw::RSN_LEVEL_TABLE_FULL && model.lvl_stash_used() == bw::kStash)
        cover_hit("level_table_full_stash_full");
      if (code == bw::RSN_LEVEL_TABLE_FULL && model.levels_live() == model.params().num_levels &&
          model.level_entries() > model.levels_live())
        cover_hit("level_table_full_price_levels");
      if (code >= bw::RSN_CO_AUCTION && code <= bw::RSN_IO_PLACE) {
        // A class code where a later check would also have refused the record
        if (msg[24] == bw::KIND_ADD && order_class >= 0) cover_hit("class_code_over_duplicate");
        if (msg[24] == bw::KIND_ADD && model.orders_live() == model.params().num_orders)
          cover_hit("class_code_over_store_full");
        if (msg[24] == bw::KIND_MODIFY && order_class < 0) cover_hit("class_code_over_unknown_id");
        if (replayed) cover_hit("class_held_replayed");
      }
      if (code == bw::RSN_MODIFY_CHANGE && order_class >= 0) {
        auto it = s.class_records.find(key);
        if (it != s.class_records.end() && it->second != order_class) cover_hit("modify_class_change");
      }
      break;
    case bw::MSG_EXEC:
      if (code == 0) cover_hit(std::string("partial_fill_") + side_name(msg));
      if (order_class == bw::CLASS_IO) {
        cover_hit(std::string("io_fill_") + side_name(msg));
        if (code == 0) cover_hit("io_partial_fill");
      }
      if (order_class == bw::CLASS_CO) cover_hit("co_fill");
      if (s.icebergs.count(key)) cover_hit("iceberg_filled");
      if (lvl_change < 0) cover_hit("level_stash_traded");
      break;
    case bw::MSG_AUCTION: {
      if (work_running) cover_hit("result_during_uncross_work");
      if (purge_running) cover_hit("result_during_purge");
      if (code & 1)
        ins.outcome = "no_cross";
      else if (code & 4)
        ins.outcome = "no_trade";
      else
        ins.outcome = "trade";
      cover_hit(std::string("auction_") + ins.outcome);
      if (!(code & 5)) cover_hit((code & 2) ? "trade_at_reference" : "trade_at_level");
      if (!(code & 5)) {
        uint64_t surplus = uint64_t(decision.surplus < 0 ? -decision.surplus : decision.surplus);
        if (decision.extra > 0)
          cover_hit(decision.extra == surplus ? "auction_io_extra_full" : "auction_io_extra_partial");
        if (decision.extra == 0 && io_before) cover_hit("auction_io_no_extra");
      } else if (io_before) {
        cover_hit((code & 1) ? "auction_io_no_cross" : "auction_io_no_trade");
      }
      if (code & 8) {
        bool high = field(&msg[12], 4) >= uint64_t(bw::kRefIndex);
        bool volume = field(&msg[16], 8) != 0;
        cover_hit(std::string("beyond_") + (high ? "high" : "low") + (volume ? "_volume" : "_no_volume"));
      }
      if (ins.drawn) cover_hit("drawn_end_fired");
      ins.drawn = false;
      ins.exported = false;
      break;
    }
    case bw::MSG_EXTENSION:
      cover_hit("auction_extension");
      if (io_before) cover_hit("extension_keeps_io");
      if (work_running) cover_hit("result_during_uncross_work");
      if (purge_running) cover_hit("result_during_purge");
      if (ins.drawn) cover_hit("drawn_end_fired");
      ins.drawn = false;
      ins.outcome = nullptr;
      break;
    case bw::MSG_STATE:
      if (model.draws_matched() > draws) {
        cover_hit("random_end_draw");
        if (field(&msg[16], 8) == ins.scheduled_end) cover_hit("draw_offset_zero");
        ins.drawn = true;
      }
      if (code == bw::PH_CALL || code == bw::PH_EXTENSION) ins.scheduled_end = field(&msg[16], 8);
      if (code == bw::PH_CALL && msg[bw::kStateKindByte] <= bw::AUCTION_VOLATILITY) {
        static const char* const kinds[] = {"opening", "closing", "volatility"};
        cover_hit(std::string("state_call_") + kinds[msg[bw::kStateKindByte]]);
      }
      break;
    case bw::MSG_RESIDUAL:
      if (!ins.exported && ins.outcome) cover_hit(std::string("export_after_") + ins.outcome);
      ins.exported = true;
      if (code == 1) cover_hit("export_iceberg_second");
      break;
    case bw::MSG_PURGE:
      if (order_class == bw::CLASS_CO || order_class == bw::CLASS_IO) {
        bool expired = code == bw::kPurgeExpiry;
        cover_hit(std::string(expired ? "expiry_" : "close_purge_") + class_names[order_class]);
        if (expired && s.icebergs.count(key)) cover_hit("expiry_iceberg");
      }
      break;
    case bw::MSG_INDICATIVE:
      if (io_before) cover_hit("ind_io_resting");
      if (code & 1) cover_hit("ind_no_cross");
      if (code & 2) cover_hit("ind_reference");
      if (code & 4) cover_hit("ind_sell_imbalance");
      if (code & 8) cover_hit("ind_beyond_band");
      break;
    default: break;
  }
  return true;
}

void cover_print() {
  for (auto& kv : state().tally) std::printf("cover point %s %llu\n", kv.first.c_str(), (unsigned long long)kv.second);
  std::printf("cover points: %zu named\n", state().tally.size());
  std::fflush(stdout);
}

}  // namespace tb
