// Bellwort-AUE transaction-level reference model
#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bw_model_ind.h"

namespace bw {

struct Params {
  int num_instruments = 16;
  int num_orders = 2048;
  int num_levels = 1024;
  int oid_buckets = 512;
  int lvl_buckets = 512;
  int hold_depth = 256;
  // Release 1.1 adds auction kinds and the CO and IO classes. Off, the model answers
  // as release 1.0 does (byte 6 reserved, AUCTION_KIND and the counters of codes 23 to
  // 25 unmapped, VERSION 1.0), for a block that does not have the feature yet
  bool auction_kinds = false;
};

// Record kinds, sides, types and places
enum Kind { KIND_ADD = 1, KIND_CANCEL = 2, KIND_MODIFY = 3, KIND_RESYNC = 4 };
enum Place { PLACE_IN_BAND = 0, PLACE_THROUGH = 1, PLACE_OUTSIDE = 2, PLACE_MARKET = 3 };
enum AuctionKind { AUCTION_OPENING = 0, AUCTION_CLOSING = 1, AUCTION_VOLATILITY = 2 };
enum OrderClass { CLASS_REGULAR = 0, CLASS_CO = 1, CLASS_IO = 2 };

// Reject reasons
enum Reason {
  RSN_NONE = 0,
  RSN_MAC_ERROR = 1,
  RSN_FRAME_LENGTH = 2,
  RSN_CRC = 3,
  RSN_SESSION_RANGE = 4,
  RSN_KIND = 5,
  RSN_QUARANTINED = 6,
  RSN_SEQ_GAP = 7,
  RSN_SEQ_REPLAY = 8,
  RSN_FIELD = 9,
  RSN_INSTR_RANGE = 10,
  RSN_QUANTITY = 11,
  RSN_PRICE_RANGE = 12,
  RSN_OFF_TICK = 13,
  RSN_LOT_SIZE = 14,
  RSN_INSTR_STATE = 15,
  RSN_HOLD_FULL = 16,
  RSN_MODIFY_CHANGE = 17,
  RSN_DUPLICATE_ID = 18,
  RSN_UNKNOWN_ID = 19,
  RSN_STORE_FULL = 20,
  RSN_ID_TABLE_FULL = 21,
  RSN_LEVEL_TABLE_FULL = 22,
  RSN_CO_AUCTION = 23,
  RSN_IO_AUCTION = 24,
  RSN_IO_PLACE = 25,
  RSN_COUNT = 26
};

enum Phase {
  PH_CLOSED = 0,
  PH_CALL = 1,
  PH_UNCROSS = 2,
  PH_EXTENSION = 3,
  PH_HANDED_OFF = 4,
  PH_CLOSING = 5
};

enum MsgType {
  MSG_ACK = 1,
  MSG_REJECT = 2,
  MSG_EXEC = 3,
  MSG_AUCTION = 4,
  MSG_EXTENSION = 5,
  MSG_STATE = 6,
  MSG_PURGE = 7,
  MSG_RESIDUAL = 8,
  MSG_INDICATIVE = 9
};

enum Command { CMD_CONFIGURE = 1, CMD_OPEN = 2, CMD_CLOSE = 3 };
enum CommandResult { CMDRES_OK = 0, CMDRES_BAD_STATE = 1, CMDRES_BAD_CONFIG = 2 };

enum Irq {
  IRQ_HOLD_OVERFLOW = 0,
  IRQ_STASH_HIGH = 1,
  IRQ_TABLE_FULL = 2,
  IRQ_QUARANTINE = 3,
  IRQ_CONFIG_ERROR = 4,
  IRQ_COUNTER_WRAP = 5,
  IRQ_COMMAND_DONE = 6
};

// Register offsets
enum Register {
  REG_ID = 0x000,
  REG_VERSION = 0x004,
  REG_GEOMETRY = 0x008,
  REG_STATUS = 0x00C,
  REG_IRQ_RAW = 0x010,
  REG_IRQ_ENABLE = 0x014,
  REG_IRQ_STATUS = 0x018,
  REG_STASH_THRESHOLD = 0x01C,
  REG_MAX_QUANTITY = 0x020,
  REG_ORDERS_LIVE = 0x024,
  REG_LEVELS_LIVE = 0x028,
  REG_STASH_USE = 0x02C,
  REG_HOLD_USE = 0x030,
  REG_QUARANTINE = 0x034,
  REG_IND_PUBLISHED = 0x038,
  REG_IND_ABANDONED = 0x03C,
  REG_CMD = 0x040,
  REG_CMD_STATUS = 0x044,
  REG_PHASE_SELECT = 0x048,
  REG_PHASE = 0x04C,
  REG_TIER_COUNT = 0x080,
  REG_LOT_SIZE = 0x084,
  REG_LOT_RECIP = 0x088,
  REG_REF_PRICE = 0x090,
  REG_MAX_PRICE = 0x098,
  REG_COLLAR = 0x0A0,
  REG_EXTENSION = 0x0A4,
  REG_EXT_DURATION = 0x0A8,
  REG_END = 0x0B0,
  REG_RANDOM_WINDOW = 0x0B8,
  REG_RANDOM_SEED = 0x0C0,
  REG_IND_INTERVAL = 0x0C4,
  REG_AUCTION_KIND = 0x0C8,
  REG_TIER_BASE = 0x100,
  REG_TIER_STRIDE = 0x20,
  REG_REJECT_COUNT = 0x200
};

constexpr int kSessions = 16;
constexpr int kStash = 8;
constexpr int kWays = 4;
constexpr int kTiers = 4;
constexpr int kBandTicks = 2048;
constexpr int kRefIndex = 1024;
constexpr int kChannels = 18;
constexpr int kChanMarketData = 16;
constexpr int kChanResidual = 17;
constexpr int kRecordBytes = 64;
constexpr int kRecordBeats = 8;
constexpr int kMsgBytes = 32;
constexpr int kSeqOffset = 8;
constexpr int kMaxEvictions = 8;
constexpr int kTickShift = 40;
constexpr int kLotShift = 32;
constexpr int64_t kPriceScale = 100000000;
constexpr uint32_t kLfsrMask = 0x80200003u;
constexpr int kWindowBits = 40;
constexpr uint64_t kCommandLead = 1000;
constexpr int kResidualIceberg = 1 << 2;
constexpr int kAckKept = 1 << 0;
constexpr int kDecidedWaiting = 16;
// Firing cycles whose ends wait apart in the phase control
constexpr int kEndGenerations = 8;
constexpr int kPurgeClose = 0;
constexpr int kPurgeExpiry = 1;
constexpr int kStateKindByte = 24;
constexpr int kClassByte = 6;
constexpr int kAuctionKindRefused = 3;

using Msg = std::array<uint8_t, kMsgBytes>;

struct Beat {
  uint64_t data = 0;
  uint8_t keep = 0xFF;
  bool last = false;
  bool user = false;
};

struct Tier {
  int64_t lower = 0;
  uint32_t tick_size = 0;
  uint64_t recip = 0;
  uint64_t base_tick = 0;
};

struct InstrConfig {
  int tier_count = 0;
  Tier tiers[kTiers];
  uint32_t lot_size = 0;
  uint64_t lot_recip = 0;
  int64_t max_price = 0;
  int collar_low = 0;
  int collar_high = 0;
  int ext_step = 0;
  int ext_max = 0;
  uint64_t ext_duration = 0;
  uint64_t random_window = 0;
  uint32_t random_seed = 0;
  uint32_t ind_interval = 0;
};

struct Staging {
  InstrConfig config;
  int64_t ref_price = 0;
  uint64_t end = 0;
  int auction_kind = AUCTION_OPENING;
};

// Decoded ingress record
struct Record {
  uint8_t bytes[kRecordBytes] = {};
  int beats = 0;
  bool mac_error = false;
  bool length_error = false;
  bool short_channel = false;
};

// Helpers shared with the testbench
uint64_t tick_recip(uint32_t tick_size);
uint64_t lot_recip(uint32_t lot_size);
std::vector<Beat> record_to_beats(const uint8_t bytes[kRecordBytes]);
void seal_record(uint8_t bytes[kRecordBytes]);
std::string describe_msg(const Msg& msg);
uint32_t msg_u32(const Msg& msg, int offset);
uint64_t msg_u64(const Msg& msg, int offset);

class Model {
 public:
  explicit Model(const Params& params);

  // Stimulus, in the order the block sees it
  void reset();
  void advance(uint64_t now, uint64_t cycle);
  void frame(const std::vector<Beat>& beats, uint64_t stamp);
  // A CMD write: returns the expected pslverr. The value that the register holds
  // after the write, merged under the strobes, is issued and enters the record path
  int cmd_write(uint32_t data, uint64_t now, bool* refused, uint32_t strb = 0xF);
  // Value that a CMD write issues
  uint32_t cmd_merged(uint32_t data, uint32_t strb) const;
  // A CMD write refused because a command is in flight
  void note_refused_command(uint32_t data, uint32_t strb = 0xF);
  // Other register accesses: returns the expected pslverr
  bool reg_write(uint32_t addr, uint32_t data, uint32_t strb);
  // Whether an address is a register
  static bool reg_mapped(uint32_t addr);
  // Expected read value of a register when it is fixed by the model
  bool reg_read(uint32_t addr, uint32_t* value) const;

  // Scoreboard: match one egress message. Returns false with a reason on mismatch
  bool match(const Msg& msg, std::string* error);
  size_t pending();
  std::string pending_summary();
  // Take the first message the model allows next, as if the block had sent it
  bool next_expected(Msg* msg, uint32_t pick = 0);
  // Distinct in-band prices with a level on either side
  int distinct_prices(int instrument) const;

  // Command results: -1 while unresolved
  int command_result(int command_id) const;
  int last_command_id() const { return last_command_; }

  // Book and table queries for tests
  int orders_live() const { return orders_live_; }
  // Price levels (instrument, side, band index) of either class, as LEVELS_LIVE counts them
  int levels_live() const { return levels_live_; }
  // Level table entries in use, one per level of each class
  int level_entries() const { return level_entries_; }
  int oid_stash_used() const;
  int lvl_stash_used() const;
  int phase(int instrument) const { return instruments_[instrument].phase; }
  int auction_kind(int instrument) const { return instruments_[instrument].auction_kind; }
  // Book version: committed operations that changed the instrument's book, modulo 2^32
  uint32_t book_version(int instrument) const { return instruments_[instrument].version; }
  uint32_t lfsr(int instrument) const { return instruments_[instrument].lfsr; }
  bool draw_armed(int instrument) const { return instruments_[instrument].draw_armed; }
  uint64_t draws_made() const { return draws_made_; }
  uint64_t draws_matched() const { return draws_matched_; }
  uint64_t free_commands() const { return free_commands_; }
  uint64_t free_commands_after() const { return free_commands_after_; }
  int ext_count(int instrument) const { return instruments_[instrument].ext_count; }
  uint64_t end_time(int instrument) const { return instruments_[instrument].end; }
  int64_t band_base(int instrument) const { return instruments_[instrument].band_base; }
  uint32_t reject_count(int reason) const { return reject_count_[reason]; }
  uint32_t irq_raw() const { return irq_raw_; }
  uint32_t quarantine_mask() const;
  uint32_t expected_seq(int session) const { return sessions_[session].expected; }
  const Staging& staging() const { return staging_; }
  uint64_t messages_matched() const { return messages_matched_; }
  uint64_t hold_full_seen() const { return hold_full_seen_; }
  uint64_t uncrosses_done() const { return uncrosses_done_; }
  int held_now() const;
  // Uncross work as the matched stream shows it
  bool work_running() const;
  bool purge_running() const { return active_purge_ >= 0; }

  // Table probes for directed tests
  static void oid_hashes(int session, uint64_t coid, uint32_t* h0, uint32_t* h1);
  static void lvl_hashes(int instrument, int band_index, uint32_t* h0, uint32_t* h1);
  // Locations: -1 absent, 1 << 24 | entry for the stash, else table << 20 | bucket * 4 + way
  int oid_location(int session, uint64_t coid) const;
  int level_location(int instrument, int side, int band_index, int level_class = CLASS_REGULAR) const;
  bool price_to_tick(int instrument, int64_t price, int* reason, int64_t* global_tick) const;

  // One line per resting order of an instrument, in rank order
  std::string book_summary(int instrument) const;

  // Consistency of the whole book against the tables
  bool self_check(std::string* error) const;

  // Book contents by table entry, for the white-box monitor
  struct LevelView {
    int side = 0;
    int index = 0;
    int level_class = CLASS_REGULAR;
    int location = -1;
    uint64_t qty = 0;
    int count = 0;
  };
  struct QueueView {
    int count = 0;
    uint64_t total = 0;
  };
  struct SideView {
    QueueView market;
    QueueView through;
    QueueView outside;
    uint64_t in_band = 0;     // regular and CO orders at regular levels
    uint64_t io_in_band = 0;  // IO orders at IO levels
  };
  std::vector<LevelView> level_views(int instrument) const;
  SideView side_view(int instrument, int side) const;
  // Resting orders of one side, queue by queue (market, through, outside, the regular
  // levels by band index, then the IO levels by band index), each queue in rank order.
  // Handles are the model's own
  struct OrderView {
    bool live = false;
    int handle = -1;
    int session = 0;
    uint64_t coid = 0;
    int otype = 0;
    int place = 0;
    int index = 0;
    int64_t price = 0;
    uint32_t qty = 0;
    uint32_t disp = 0;
    int oid_location = -1;
    int instrument = 0;
    int side = 0;
    int order_class = CLASS_REGULAR;
  };
  struct QueueOrders {
    int place = 0;
    int index = 0;
    int level_class = CLASS_REGULAR;
    int location = -1;  // level location for an in-band queue
    std::vector<OrderView> orders;
  };
  std::vector<QueueOrders> queue_views(int instrument, int side) const;
  // Handle held by an order-ID way entry (table << 20 | bucket * 4 + way), -1 when free
  int oid_way_handle(int location) const;
  // Handle of the live order under a key, -1 when none
  int order_handle(int session, uint64_t coid) const { return oid_find(session, coid); }
  OrderView order_view(int handle) const;
  // Order-ID way entries written from now on, in write order, as pairs of the
  // location (table << 20 | bucket * 4 + way, or 1 << 24 | entry for a key moved to the
  // stash) and the handle placed there (-1 for a delete from a way)
  void set_oid_journal(std::vector<int>* journal) { oid_journal_ = journal; }
  // Queue edits of resting orders from now on, in edit order. A link appends the
  // order after prev (-1 for an empty queue), an unlink takes it from between prev
  // and next, and a change alters its quantities in place
  enum BookEditKind { EDIT_LINK = 0, EDIT_UNLINK = 1, EDIT_CHANGE = 2 };
  struct BookEdit {
    int kind = EDIT_CHANGE;
    int handle = -1;
    int prev = -1;
    int next = -1;
  };
  void set_book_journal(std::vector<BookEdit>* journal) { book_journal_ = journal; }
  // One in-band level; false when the side has no level of that class at that index
  bool level_view(int instrument, int side, int index, LevelView* view, int level_class = CLASS_REGULAR) const;

  // Auction decision, exposed for hand-worked model tests. Volume and surplus are
  // those of the regular and CO orders (v0 and s0, or the beyond-band figures). The
  // IO figures are set whenever v0 is not zero and there is no breach beyond the band
  struct Decision {
    int outcome = 0;  // 0 trade, 1 no cross, 2 extend, 3 no trade
    int index = kRefIndex;
    uint64_t volume = 0;
    int64_t surplus = 0;
    int64_t price = 0;
    bool beyond = false;  // breach beyond the band
    bool high = false;    // breach on the high side
    uint64_t io_demand = 0;  // IO buys at the index and above
    uint64_t io_supply = 0;  // IO sells at the index and below
    uint64_t extra = 0;      // IO volume opposite the surplus
    int64_t remaining = 0;   // surplus left after the extra volume
    // Volume that trades when the outcome is a trade (V = v0 + extra)
    uint64_t traded() const { return volume + extra; }
  };
  Decision decide(int instrument) const;

  // Random end: one LFSR step and the offset a draw adds to the scheduled end
  static uint32_t lfsr_step(uint32_t value);
  static uint64_t draw_offset(uint32_t lfsr, uint64_t window);

  // Hand-driven book operations for model tests (bypass framing)
  const Params& params() const { return params_; }

  // Indicative publication
  IndChecker& ind() { return ind_; }
  IndFigures indicative_figures(int instrument) const;
  // For a stand-in of the block: an indicative that the rules allow now
  bool next_indicative(uint64_t cycle, uint32_t pick, Msg* msg);

 private:
  struct Order {
    bool live = false;
    int session = 0;
    uint64_t coid = 0;
    int instrument = 0;
    int side = 0;
    int otype = 0;
    int order_class = CLASS_REGULAR;
    int place = 0;
    int index = 0;
    int64_t price = 0;
    uint32_t qty = 0;
    uint32_t disp = 0;
    int oid_loc = -1;
  };
  struct Level {
    uint64_t qty = 0;
    std::deque<int> queue;
    int loc = -1;
    int64_t price = 0;
  };
  struct BookSide {
    std::deque<int> market;
    std::deque<int> through;
    std::deque<int> outside;
    std::map<int, Level> levels;     // regular and CO orders
    std::map<int, Level> io_levels;  // IO orders
    std::map<int, Level>& levels_of(int order_class) { return order_class == CLASS_IO ? io_levels : levels; }
    const std::map<int, Level>& levels_of(int order_class) const {
      return order_class == CLASS_IO ? io_levels : levels;
    }
  };
  struct Instrument {
    bool configured = false;
    InstrConfig config;
    int phase = PH_CLOSED;
    int64_t ref_price = 0;
    int64_t band_base = 0;
    int collar_low = 0;
    int collar_high = 0;
    int ext_count = 0;
    uint64_t end = 0;
    int auction_kind = AUCTION_OPENING;
    BookSide side[2];
    uint32_t version = 0;
    uint32_t lfsr = 1;
    bool draw_armed = false;    // the current end is a scheduled end that draws
    bool draw_pending = false;  // a draw's state message is still to come
    Msg draw_msg{};
    int alt_open = -1;          // OPEN applied before an end that may instead follow its hand-off
    bool alt_config_error = false;
    // Scoreboard state
    std::deque<int> open_entries;  // unresolved chain entries of this instrument
    std::deque<int> held;          // entries waiting in the hold list
    int uncross = -1;              // active uncross stream
    int purge = -1;                // active purge stream
    uint64_t last_final_cycle = 0;
    bool had_final = false;
    // Cycle in which time of day reached the end, and the last message of the
    // instrument that the end had to wait for
    uint64_t reach_end = UINT64_MAX;
    uint64_t reach_cycle = 0;
    bool reached = false;
    bool reach_known = false;  // reached after the end was set, so the cycle is exact
    uint64_t event_cycle = 0;
  };
  struct Session {
    uint32_t expected = 1;
    bool quarantined = false;
  };
  enum EntryState { ENTRY_WAITING = 0, ENTRY_WINDOW = 1, ENTRY_HELD = 2, ENTRY_DONE = 3 };
  struct Entry {
    int id = 0;
    bool is_cmd = false;
    int cmd_code = 0;
    int staging = -1;
    int cmd_result = -1;
    uint64_t stamp = 0;
    int kind = 0;
    int kind_raw = 0;
    int session = 0;
    int side = 0;
    int otype = 0;
    int order_class = CLASS_REGULAR;
    int side_bit = 0;
    int otype_bit = 0;
    int instrument = 0;
    int instr_raw = 0;
    uint32_t seq = 0;
    uint64_t coid = 0;
    int64_t price = 0;
    uint32_t qty = 0;
    uint32_t disp = 0;
    int channel = 0;
    int pre_reason = 0;
    bool has_instrument = false;
    int state = ENTRY_WAITING;
    bool holdable = false;
    int hold_bound = 0;
    bool free_cmd = false;  // command that may meet its instrument's end either way
    // Received before a MAX_QUANTITY write that changes its quantity check, so either
    // outcome of that check may follow
    bool quantity_free = false;
    uint64_t done_cycle = 0;
  };
  struct Fill {
    int handle;
    uint32_t qty;
    bool complete;
  };
  struct Residual {
    int handle;
    int code;
    bool iceberg;
    bool expire;  // a CO or IO order, expired on its session's channel
  };
  struct UncrossJob {
    int instrument = 0;
    Decision decision;
    bool started = false;
    Msg first{};
    std::vector<Fill> fills[2];
    size_t next[2] = {0, 0};
    int64_t trade_price = 0;
    int new_phase = PH_HANDED_OFF;
    bool export_built = false;
    std::vector<Residual> exports;
    size_t next_export = 0;
    // Start window: the earliest cycle the end can have fired, and the latest when it fires at once
    uint64_t early = 0;
    uint64_t late = 0;
    uint64_t end = 0;
    std::set<uint64_t> crowd;      // firing cycles of other ends that may have waited beside it
    uint64_t result_index = 0;     // place of the auction result in the matched stream
    bool worked = false;           // a report or export message of it was matched
    uint64_t last_work_index = 0;  // place of its latest report or export message
  };
  struct PurgeJob {
    int instrument = 0;
    std::vector<int> handles;
    size_t next = 0;
    int command = -1;
    uint64_t closing_index = 0;  // place of the closing state message in the matched stream
    bool started = false;
  };
  struct Outcome {
    bool silent = false;
    bool holdable = false;
    bool blocked = false;  // waits for its instrument's draw message
    int reason = 0;
    Msg msg{};
  };
  struct Candidate {
    // 0 chain head, 1 hold-full window, 2 held replay, 3 uncross, 4 purge, 5 draw message,
    // 6 an end that fires ahead of a command near it, 7 an OPEN that followed the hand-off,
    // 8 a later record that shows the end fired ahead of the command near it
    int source = 0;
    // The other outcome of a free quantity check (sources 0 and 2, and 1 for a QUANTITY
    // reject of a record in the hold-full window)
    bool other_quantity = false;
    int entry = -1;
    int instrument = -1;
    int step = 0;  // uncross: 0 first, 1 buy fill, 2 sell fill, 3 final, 4 export; purge: 0 order, 1 final
    Msg msg{};
  };

  // Framing, sessions and eager checks
  Entry decode(const std::vector<Beat>& beats, uint64_t stamp);

  // Lazy evaluation at commit
  Outcome evaluate(Entry& entry, bool apply);
  Outcome evaluate_record(Entry& entry, bool apply);
  Outcome evaluate_command(Entry& entry, bool apply);
  bool holdable_now(const Entry& entry) const;
  void toggle_quantity(Entry& entry);
  Outcome other_quantity_outcome(Entry& entry);
  int price_check(int instrument, int64_t price, int* place, int* index) const;
  Msg reject_msg(const Entry& entry, int reason) const;
  Msg ack_msg(const Entry& entry, uint32_t qty, bool kept = false) const;
  Msg residual_msg(const Residual& item) const;
  Outcome evaluate_modify(Entry& entry, bool apply, int place, int index);
  // The kind defaults to the instrument's own; an OPEN names the kind it sets
  Msg state_msg(int instrument, int phase, int ext_count, uint64_t end, int kind = -1) const;
  Msg order_msg(int type, int handle, uint32_t qty, int code, int64_t price) const;
  void count_reject(int reason);

  // Book and tables
  int add_order(const Entry& entry, int place, int index);
  void remove_order(int handle);
  void reduce_order(int handle, uint32_t qty);
  void modify_order(int handle, const Entry& entry, int place, int index, bool keep);
  void build_export(UncrossJob& job);
  int oid_find(int session, uint64_t coid) const;
  bool oid_has_room(int session, uint64_t coid) const;
  void oid_insert(int handle);
  void oid_erase(int handle);
  int lvl_free_location(int instrument, int side, int index) const;
  void lvl_insert(int instrument, int side, int index, int level_class, int location);
  void lvl_erase(int location);
  bool price_level_live(int instrument, int side, int index) const;
  bool needs_level(int instrument, int side, int index, int level_class) const;
  Level& create_level(int instrument, int side, int index, int level_class, int64_t price);
  void erase_level(int instrument, int side, int index, int level_class);
  int class_check(const Entry& entry, int place) const;
  void io_figures(int instrument, Decision* decision) const;
  void allocate(int instrument, UncrossJob* job) const;
  void update_stash_irq();

  // Scoreboard
  void walk();
  void fire_ready();
  bool try_fire(int instrument);
  bool end_reached(int instrument, bool* free_ahead);
  void fire(int instrument);
  Msg first_end_msg(int instrument) const;
  void start_uncross(int instrument);
  void finish_uncross(int instrument);
  void start_purge(int instrument, int command);
  uint64_t records_passed(uint64_t end);
  bool starts_before(const UncrossJob& first, const UncrossJob& second);
  bool result_allowed(int job);
  bool work_allowed(int job) const;
  bool purge_allowed(const PurgeJob& job) const;
  bool empty_purge_allowed(const PurgeJob& job) const;
  static int purge_tag(int purge) { return -1 - purge; }
  bool in_closing(int tag) const;
  void leave_closing(int tag);
  void settle_jobs();
  std::vector<Candidate> candidates();
  void apply(const Candidate& candidate);
  void resolve(Entry& entry);
  void close_window_before(int entry_id);
  void drop_held(int instrument, int entry_id);
  void drop_alternative(const Entry& entry);
  int count_held_records() const;

  Params params_;
  int log_oid_ = 0;
  int log_lvl_ = 0;
  uint64_t now_ = 0;
  uint64_t step_now_ = 0;
  uint64_t cycle_ = 0;
  // Time of day and cycle of recent steps, oldest first
  std::deque<std::pair<uint64_t, uint64_t>> time_history_;
  bool reach_cycle_of(uint64_t end, uint64_t* cycle) const;
  uint64_t latest_start(const UncrossJob& job);
  uint64_t fire_key(const UncrossJob& job, int index);

  Session sessions_[kSessions];
  std::vector<Instrument> instruments_;
  std::vector<Order> orders_;
  std::vector<int> free_handles_;
  int orders_live_ = 0;
  int levels_live_ = 0;
  int level_entries_ = 0;
  std::vector<int> oid_ways_[2];
  int oid_stash_[kStash];
  std::vector<uint32_t> lvl_ways_[2];  // key + 1, 0 empty
  uint32_t lvl_stash_[kStash];
  std::vector<int>* oid_journal_ = nullptr;
  std::vector<BookEdit>* book_journal_ = nullptr;
  void journal_edit(int kind, int handle, int prev, int next);
  void link_order(int handle, std::deque<int>& queue);
  void unlink_order(int handle, std::deque<int>& queue);

  // Registers
  std::map<uint32_t, uint32_t> stage_words_;
  Staging staging_;
  uint32_t irq_raw_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t stash_threshold_ = 6;
  bool stash_compare_due_ = false;
  uint32_t max_quantity_ = 1000000000u;
  uint32_t phase_select_ = 0;
  uint32_t reject_count_[RSN_COUNT] = {};
  uint32_t cmd_status_ = 0;
  uint32_t cmd_value_ = 0;
  bool cmd_written_ = false;

  // Scoreboard state
  std::vector<Entry> entries_;
  std::vector<Staging> stagings_;
  size_t head_ = 0;
  std::vector<int> window_;
  std::vector<UncrossJob> uncrosses_;
  std::vector<PurgeJob> purges_;
  std::deque<int> alloc_queue_;  // published uncrosses, in start order, until their last report or export
  size_t resolved_prefix_ = 0;         // leading entries whose message was seen
  std::vector<uint64_t> prefix_done_;  // latest message cycle of the records among them
  std::deque<int> closing_;      // jobs done with their work and not yet with their state message (purges by purge_tag)
  int active_purge_ = -1;        // instrument whose purge has sent a cancel and not yet its last
  uint64_t last_finish_index_ = 0;
  uint32_t channel_seq_[kChannels] = {};
  uint64_t messages_matched_ = 0;
  uint64_t hold_full_seen_ = 0;
  uint64_t uncrosses_done_ = 0;
  uint64_t draws_made_ = 0;
  uint64_t draws_matched_ = 0;
  uint64_t free_commands_ = 0;
  uint64_t free_commands_after_ = 0;
  int last_command_ = -1;

  // Indicative publication
  bool ind_open(int instrument) const;
  void ind_sync();
  bool ind_match(const Msg& msg, std::string* error);
  IndChecker ind_;
};

}  // namespace bw
