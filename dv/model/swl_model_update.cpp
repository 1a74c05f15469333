// Table updates: commands, their effect on the tables and lookups beside them
#include <algorithm>
#include <cstdio>

#include "swl_model.h"

namespace swl {

const char* to_string(UpdateStatus status) {
  switch (status) {
    case UpdateStatus::Ok: return "OK";
    case UpdateStatus::Window: return "ERR_WINDOW";
    case UpdateStatus::FilterRegion: return "ERR_FILTER_REGION";
    case UpdateStatus::Spare: return "ERR_SPARE";
    case UpdateStatus::Full: return "ERR_FULL";
    case UpdateStatus::NotFound: return "ERR_NOT_FOUND";
    case UpdateStatus::DrainBusy: return "ERR_DRAIN_BUSY";
    case UpdateStatus::Config: return "ERR_CONFIG";
    case UpdateStatus::Opcode: return "ERR_OPCODE";
    case UpdateStatus::ReadResp: return "ERR_READ_RESP";
    case UpdateStatus::WriteResp: return "ERR_WRITE_RESP";
  }
  return "?";
}

const char* to_string(UpdateStep step) {
  switch (step) {
    case UpdateStep::None: return "none";
    case UpdateStep::Check: return "check";
    case UpdateStep::PrimaryRead: return "primary read";
    case UpdateStep::OverflowRead: return "overflow read";
    case UpdateStep::SpareWrite: return "spare write";
    case UpdateStep::EntryWrite: return "entry write";
    case UpdateStep::HeaderWrite: return "header write";
    case UpdateStep::LengthWrite: return "length write";
    case UpdateStep::Switch: return "switch";
  }
  return "?";
}

Route UpdateCommand::route() const {
  Route route;
  route.tenant = tenant;
  route.family = family & 1;
  route.length = length;
  route.prefix = prefix.masked(std::min(length, 128u));
  route.nexthop = nexthop & 0xFFFFFF;
  return route;
}

namespace {

// Puts value into bits [low, low + width) of a word array
void put_bits(uint32_t* words, unsigned low, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = low + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint64_t low_bits(unsigned width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

bool window_holds(const TenantConfig& tc, uint64_t address) {
  if (tc.window_log2 < 6 || tc.window_log2 > 40) return false;
  if (tc.window_log2 == 40) return (address >> 40) == 0 && tc.window_base == 0;
  return (address & ~low_bits(tc.window_log2)) == tc.window_base;
}

bool has_slot(const FamilyConfig& fc, unsigned slots) {
  for (unsigned slot = 0; slot < slots; ++slot) {
    if (fc.lengths[slot] != kLenUnused) return true;
  }
  return false;
}

bool ranges_overlap(uint64_t a, uint64_t a_size, uint64_t b, uint64_t b_size) {
  return a < b + b_size && b < a + a_size;
}

int find_in(const Bucket& bucket, const Route& route) {
  const BucketHeader header = get_header(bucket);
  for (unsigned index = 0; index < entries_per_bucket(route.family); ++index) {
    if (!((header.entry_valid >> index) & 1)) continue;
    const Entry entry = get_entry(bucket, route.family, index);
    const bool same = route.family == kFamilyV4 ? entry.prefix.v4() == route.prefix.v4()
                                                : entry.prefix == route.prefix;
    if (same && entry.tenant == route.tenant && entry.length == route.length) {
      return static_cast<int>(index);
    }
  }
  return -1;
}

unsigned length_byte(unsigned family) { return family == kFamilyV4 ? 4 : 16; }

// An entry is free when its valid bit is clear and its length is the unused
// code; a cleared entry with any other length is left alone
int free_in(const Bucket& bucket, unsigned family) {
  const BucketHeader header = get_header(bucket);
  for (unsigned index = 0; index < entries_per_bucket(family); ++index) {
    const bool unused = bucket[entry_offset(family, index) + length_byte(family)] == kLenUnused;
    if (!((header.entry_valid >> index) & 1) && unused) return static_cast<int>(index);
  }
  return -1;
}

uint64_t byte_range(unsigned first, unsigned count) {
  return (count >= 64 ? ~uint64_t{0} : (uint64_t{1} << count) - 1) << first;
}

unsigned entry_bytes(unsigned family) { return family == kFamilyV4 ? 12 : 24; }
unsigned nexthop_byte(unsigned family) { return family == kFamilyV4 ? 9 : 21; }

Entry entry_of(const Route& route) {
  Entry entry;
  entry.prefix = route.prefix;
  entry.length = static_cast<uint8_t>(route.length);
  entry.tenant = static_cast<uint8_t>(route.tenant & 0xF);
  entry.nexthop = route.nexthop & 0xFFFFFF;
  return entry;
}

}  // namespace

void pack_update(const UpdateCommand& c, uint32_t words[12]) {
  std::fill(words, words + 12, 0);
  put_bits(words, 0, 4, c.op);
  put_bits(words, 4, 16, c.tag);
  put_bits(words, 20, 4, c.tenant);
  put_bits(words, 24, 1, c.family);
  put_bits(words, 25, 64, c.prefix.lo);
  put_bits(words, 89, 64, c.prefix.hi);
  put_bits(words, 153, 8, c.length);
  put_bits(words, 161, 24, c.nexthop);
  put_bits(words, 185, 34, c.bucket);
  put_bits(words, 219, 34, c.spare_bucket);
  put_bits(words, 253, 1, c.spare_valid);
  put_bits(words, 254, 64, c.filter_data);
  put_bits(words, 318, 12, c.filter_word);
  put_bits(words, 330, 5, c.filter_bank);
  put_bits(words, 335, 1, c.filter_valid);
}

std::string to_string(const UpdateCommand& c) {
  static const char* const names[] = {"op0", "ADD", "DELETE", "FILTER_WRITE", "EPOCH_SWITCH"};
  char text[256];
  std::snprintf(text, sizeof text,
                "%s tag 0x%04x tenant %u %s/%u nexthop 0x%06x bucket 0x%llx spare %d:0x%llx filter "
                "%d:%u:%u",
                c.op < 5 ? names[c.op] : "bad op", c.tag, c.tenant,
                to_string(c.prefix, c.family & 1).c_str(), c.length, c.nexthop,
                static_cast<unsigned long long>(c.bucket), c.spare_valid,
                static_cast<unsigned long long>(c.spare_bucket), c.filter_valid, c.filter_bank,
                c.filter_word);
  return text;
}

UpdateResponse UpdateResponse::unpack(uint32_t word) {
  UpdateResponse response;
  response.tag = word & 0xFFFF;
  response.tenant = (word >> 16) & 0xF;
  response.status = static_cast<UpdateStatus>((word >> 20) & 0xF);
  response.step = static_cast<UpdateStep>((word >> 24) & 0xF);
  response.reserved = word >> 28;
  return response;
}

std::string to_string(const UpdateResponse& r) {
  char text[96];
  std::snprintf(text, sizeof text, "tag 0x%04x tenant %u %s step %s", r.tag, r.tenant,
                to_string(r.status), to_string(r.step));
  return text;
}

void apply_write(Bucket& bucket, const BucketWrite& write) {
  for (unsigned n = 0; n < kBucketBytes; ++n) {
    if ((write.strobe >> n) & 1) bucket[n] = write.data[n];
  }
}

// Update model

UpdateModel::UpdateModel(Config& config)
    : config_(config), filters_(config.build), tries_(config.p().tenants) {}

void UpdateModel::load(const TableBuilder& tables) {
  memory_ = tables.memory();
  filters_ = tables.filters();
  tries_ = TrieSet(config_.p().tenants);
  routes_.clear();
  family_of_.clear();
  for (const Route& route : tables.routes()) {
    routes_[{route.tenant, route.family, route.length, route.prefix}] = route.nexthop;
    tries_.insert(route);
    const TenantConfig& tc = config_.tenant[route.tenant];
    for (const BankConfig& bank : tc.bank) {
      const FamilyConfig& fc = bank.family[route.family];
      const uint64_t hash = lpm_hash(config_.matrix, route.prefix, route.length, route.family, fc.salt);
      const uint64_t primary = bucket_address(hash, fc);
      family_of_[primary] = route.family;
      const auto where = locate(route, primary);
      if (where) family_of_[where->first] = route.family;
    }
  }

  // Software writes the unused code into every free entry of the tables and
  // overflow buckets before the tenant is enabled
  const unsigned slots = config_.p().banks;
  for (const TenantConfig& tc : config_.tenant) {
    for (const BankConfig& bank : tc.bank) {
      for (unsigned f = 0; f < 2; ++f) {
        const FamilyConfig& fc = bank.family[f];
        if (!has_slot(fc, slots) || fc.table_log2 > 20) continue;
        for (uint64_t index = 0; index < (uint64_t{1} << fc.table_log2); ++index) {
          family_of_[fc.table_base + 64 * index] = f;
        }
      }
    }
  }
  for (const auto& [address, family] : family_of_) {
    Bucket& bucket = memory_.at(address);
    const BucketHeader header = get_header(bucket);
    for (unsigned index = 0; index < entries_per_bucket(family); ++index) {
      if (!((header.entry_valid >> index) & 1)) bucket[entry_offset(family, index) + length_byte(family)] = kLenUnused;
    }
  }
}

std::optional<std::pair<uint64_t, unsigned>> UpdateModel::locate(const Route& route,
                                                                 uint64_t primary) const {
  const Bucket first = memory_.read(primary);
  int index = find_in(first, route);
  if (index >= 0) return std::make_pair(primary, static_cast<unsigned>(index));
  const BucketHeader header = get_header(first);
  if (!header.overflow_valid) return std::nullopt;
  const uint64_t overflow = header.overflow_ptr << 6;
  index = find_in(memory_.read(overflow), route);
  if (index >= 0) return std::make_pair(overflow, static_cast<unsigned>(index));
  return std::nullopt;
}

CheckOutcome UpdateModel::switch_check(unsigned tenant, const std::vector<bool>& draining) const {
  return switch_checks(config_, tenant, draining);
}

bool UpdateModel::spare_allowed(unsigned tenant, uint64_t address) const {
  const TenantConfig& tc = config_.tenant.at(tenant);
  if (!window_holds(tc, address)) return false;
  for (const BankConfig& bank : tc.bank) {
    for (const FamilyConfig& fc : bank.family) {
      if (!has_slot(fc, config_.p().banks) || fc.table_log2 > 34) continue;
      if (ranges_overlap(fc.table_base, uint64_t{64} << fc.table_log2, address, kBucketBytes)) return false;
    }
  }
  return true;
}

bool UpdateModel::filter_word_allowed(unsigned tenant, unsigned family, unsigned bank,
                                      unsigned word) const {
  if (bank >= config_.p().banks) return false;
  if (word_of_other_tenant(config_, tenant, word)) return false;
  for (const BankConfig& config_bank : config_.tenant.at(tenant).bank) {
    const FamilyConfig& fc = config_bank.family[family & 1];
    const uint64_t size = uint64_t{1} << std::min(fc.region_log2, 40u);
    if (word >= fc.region_base && word < fc.region_base + size) return true;
  }
  return false;
}

std::optional<uint32_t> UpdateModel::route(unsigned tenant, unsigned family, unsigned length,
                                           const Key& prefix) const {
  auto it = routes_.find({tenant, family & 1, length, prefix.masked(length)});
  if (it == routes_.end()) return std::nullopt;
  return it->second;
}

UpdatePlan UpdateModel::plan(const UpdateCommand& command, const UpdateContext& context) const {
  const BuildParams& p = config_.p();
  UpdatePlan plan;
  auto refuse = [&plan](UpdateStatus status, std::optional<UpdateStep> step) {
    plan.status = status;
    plan.step = step;
    plan.writes.clear();
    plan.writes_done = 0;
    plan.filter = false;
    plan.flip = false;
    return plan;
  };

  // Checks
  const UpdateOp op = static_cast<UpdateOp>(command.op);
  if (command.op < 1 || command.op > 4 || command.tenant >= p.tenants) {
    return refuse(UpdateStatus::Opcode, UpdateStep::Check);
  }
  const TenantConfig& tc = config_.tenant[command.tenant];
  const unsigned family = command.family & 1;
  if (op == UpdateOp::EpochSwitch) {
    if (context.drain_busy == 1) return refuse(UpdateStatus::DrainBusy, UpdateStep::Switch);
    const CheckOutcome outcome = switch_check(command.tenant, context.draining);
    if (!outcome.passed()) {
      refuse(UpdateStatus::Config, UpdateStep::Switch);
      plan.check_status = outcome.status;
      return plan;
    }
    plan.flip = true;
    return plan;
  }
  const bool route_command = op == UpdateOp::Add || op == UpdateOp::Delete;
  if (route_command) {
    if (!tc.enable) return refuse(UpdateStatus::Window, UpdateStep::Check);
    if (command.length > (family == kFamilyV4 ? 32u : 128u)) {
      return refuse(UpdateStatus::Config, UpdateStep::Check);
    }
    if (!window_holds(tc, command.bucket << 6)) return refuse(UpdateStatus::Window, UpdateStep::Check);
    if (op == UpdateOp::Add && command.spare_valid &&
        !spare_allowed(command.tenant, command.spare_bucket << 6)) {
      return refuse(UpdateStatus::Spare, UpdateStep::Check);
    }
  }
  if (command.filter_valid || op == UpdateOp::FilterWrite) {
    if (!filter_word_allowed(command.tenant, family, command.filter_bank, command.filter_word)) {
      return refuse(UpdateStatus::FilterRegion, UpdateStep::Check);
    }
    plan.filter = true;
  }
  if (!route_command) return plan;

  // Reads
  const unsigned beats = p.beats_per_bucket;
  const uint64_t primary = command.bucket << 6;
  plan.reads.push_back(primary);
  if (memory_.read_fails(primary, beats)) return refuse(UpdateStatus::ReadResp, UpdateStep::PrimaryRead);
  const Bucket first = memory_.read(primary);
  const BucketHeader header = get_header(first);
  std::optional<uint64_t> overflow;
  if (header.overflow_valid) {
    const uint64_t address = header.overflow_ptr << 6;
    if (!window_holds(tc, address)) return refuse(UpdateStatus::Window, UpdateStep::OverflowRead);
    plan.reads.push_back(address);
    if (memory_.read_fails(address, beats)) return refuse(UpdateStatus::ReadResp, UpdateStep::OverflowRead);
    overflow = address;
  }

  const Route route = command.route();
  std::vector<uint64_t> holders{primary};
  if (overflow) holders.push_back(*overflow);
  std::optional<std::pair<uint64_t, unsigned>> found;
  for (uint64_t address : holders) {
    const int index = find_in(memory_.read(address), route);
    if (index >= 0 && !found) found = std::make_pair(address, static_cast<unsigned>(index));
  }

  auto header_write = [](uint64_t address, Bucket bucket, const BucketHeader& value, uint64_t strobe) {
    BucketWrite write;
    write.address = address;
    set_header(bucket, value);
    write.data = bucket;
    write.strobe = strobe;
    write.step = UpdateStep::HeaderWrite;
    return write;
  };

  if (op == UpdateOp::Add) {
    if (found) {
      // Next hop of the present entry
      Bucket bucket = memory_.read(found->first);
      Entry entry = get_entry(bucket, family, found->second);
      entry.nexthop = route.nexthop;
      set_entry(bucket, family, found->second, entry);
      BucketWrite write;
      write.address = found->first;
      write.data = bucket;
      write.strobe = byte_range(entry_offset(family, found->second) + nexthop_byte(family), 3);
      write.step = UpdateStep::EntryWrite;
      plan.writes.push_back(write);
    } else {
      std::optional<std::pair<uint64_t, unsigned>> slot;
      for (uint64_t address : holders) {
        const int index = free_in(memory_.read(address), family);
        if (index >= 0) {
          slot = std::make_pair(address, static_cast<unsigned>(index));
          break;
        }
      }
      if (slot) {
        // Entry with its valid bit clear, then the valid bit
        Bucket bucket = memory_.read(slot->first);
        set_entry(bucket, family, slot->second, entry_of(route));
        BucketWrite write;
        write.address = slot->first;
        write.data = bucket;
        write.strobe = byte_range(entry_offset(family, slot->second), entry_bytes(family));
        write.step = UpdateStep::EntryWrite;
        plan.writes.push_back(write);
        BucketHeader value = get_header(bucket);
        value.entry_valid |= 1u << slot->second;
        plan.writes.push_back(header_write(slot->first, bucket, value, byte_range(0, 1)));
      } else if (!overflow && command.spare_valid) {
        if (context.spare_refused == 1) return refuse(UpdateStatus::Spare, UpdateStep::SpareWrite);
        // Whole spare bucket, then the link in the primary header
        const uint64_t spare = command.spare_bucket << 6;
        Bucket bucket{};
        for (unsigned index = 1; index < entries_per_bucket(family); ++index) {
          bucket[entry_offset(family, index) + length_byte(family)] = kLenUnused;
        }
        set_entry(bucket, family, 0, entry_of(route));
        BucketHeader value;
        value.entry_valid = 1;
        set_header(bucket, value);
        BucketWrite write;
        write.address = spare;
        write.data = bucket;
        write.strobe = ~uint64_t{0};
        write.step = UpdateStep::SpareWrite;
        plan.writes.push_back(write);
        BucketHeader link = header;
        link.overflow_valid = true;
        link.overflow_ptr = command.spare_bucket;
        plan.writes.push_back(header_write(primary, first, link, byte_range(0, 5)));
      } else {
        return refuse(UpdateStatus::Full, UpdateStep::Check);
      }
    }
  } else {
    if (!found) return refuse(UpdateStatus::NotFound, UpdateStep::Check);
    // Valid bit, then the deleted length, then an unlink of an emptied overflow
    Bucket bucket = memory_.read(found->first);
    BucketHeader value = get_header(bucket);
    value.entry_valid &= static_cast<uint8_t>(~(1u << found->second));
    plan.writes.push_back(header_write(found->first, bucket, value, byte_range(0, 1)));
    set_header(bucket, value);
    bucket[entry_offset(family, found->second) + length_byte(family)] = kLenUnused;
    BucketWrite write;
    write.address = found->first;
    write.data = bucket;
    write.strobe = byte_range(entry_offset(family, found->second) + length_byte(family), 1);
    write.step = UpdateStep::LengthWrite;
    plan.writes.push_back(write);
    if (found->first != primary && value.entry_valid == 0) {
      BucketHeader unlink = header;
      unlink.overflow_valid = false;
      plan.writes.push_back(header_write(primary, first, unlink, byte_range(0, 1)));
    }
  }

  plan.writes_done = plan.writes.size();
  if (context.failing_write >= 0 && static_cast<size_t>(context.failing_write) < plan.writes.size()) {
    plan.writes_done = static_cast<size_t>(context.failing_write);
    plan.status = UpdateStatus::WriteResp;
    plan.step = plan.writes[plan.writes_done].step;
    plan.filter = false;
  }
  return plan;
}

void UpdateModel::apply(const UpdateCommand& command, const UpdatePlan& plan) {
  for (size_t i = 0; i < plan.writes_done && i < plan.writes.size(); ++i) {
    const BucketWrite& write = plan.writes[i];
    apply_write(memory_.at(write.address), write);
    if (write.step == UpdateStep::SpareWrite || write.step == UpdateStep::EntryWrite) {
      family_of_[write.address] = command.family & 1;
    }
  }
  if (plan.status == UpdateStatus::Ok && plan.filter) {
    filters_.set_word(command.filter_bank, command.filter_word, command.filter_data);
  }
  if (plan.flip) config_.tenant[command.tenant].active_bank ^= 1;
  if (plan.status == UpdateStatus::Config && plan.check_status) check_status_ = plan.check_status;

  // Route state follows the valid entries
  const UpdateOp op = static_cast<UpdateOp>(command.op);
  if ((op != UpdateOp::Add && op != UpdateOp::Delete) || plan.writes_done == 0) return;
  const Route route = command.route();
  const auto where = locate(route, command.bucket << 6);
  const RouteKey key{route.tenant, route.family, route.length, route.prefix};
  if (where) {
    const Entry entry = get_entry(memory_.read(where->first), route.family, where->second);
    Route present = route;
    present.nexthop = entry.nexthop;
    routes_[key] = entry.nexthop;
    tries_.insert(present);
  } else if (routes_.erase(key)) {
    tries_.erase(route);
  }
}

std::vector<std::string> UpdateModel::compare(const MemoryImage& other) const {
  std::vector<std::string> differences;
  std::set<uint64_t> addresses;
  for (const auto& entry : memory_.buckets()) addresses.insert(entry.first);
  for (const auto& entry : other.buckets()) addresses.insert(entry.first);
  for (uint64_t address : addresses) {
    const Bucket want = memory_.read(address);
    const Bucket got = other.read(address);
    const BucketHeader wh = get_header(want);
    const BucketHeader gh = get_header(got);
    char text[160];
    auto note = [&](const char* what) {
      std::snprintf(text, sizeof text, "bucket 0x%010llx: %s", static_cast<unsigned long long>(address), what);
      differences.push_back(text);
    };
    if (wh.entry_valid != gh.entry_valid) note("entry valid bits differ");
    if (wh.overflow_valid != gh.overflow_valid) note("overflow valid bit differs");
    if (wh.overflow_valid && gh.overflow_valid && wh.overflow_ptr != gh.overflow_ptr) note("overflow pointer differs");
    auto family_it = family_of_.find(address);
    if (family_it == family_of_.end()) {
      if (wh.entry_valid == 0 && gh.entry_valid == 0) continue;
      note("entries in a bucket of no known family");
      continue;
    }
    const unsigned family = family_it->second;
    for (unsigned index = 0; index < entries_per_bucket(family); ++index) {
      const Entry we = get_entry(want, family, index);
      const Entry ge = get_entry(got, family, index);
      if ((wh.entry_valid >> index) & 1) {
        const bool same = we.tenant == ge.tenant && we.length == ge.length && we.nexthop == ge.nexthop &&
                          (family == kFamilyV4 ? we.prefix.v4() == ge.prefix.v4() : we.prefix == ge.prefix);
        if (!same) note("valid entry differs");
      } else if (we.length == kLenUnused && ge.length != kLenUnused) {
        note("deleted entry keeps its length");
      } else if (we.length == kLenUnused) {
        // Unused and deleted entries match byte for byte, which holds a
        // spare's unused entries to zero apart from the length byte
        const unsigned offset = entry_offset(family, index);
        const unsigned size = family == kFamilyV4 ? 12 : 24;
        if (!std::equal(want.begin() + offset, want.begin() + offset + size, got.begin() + offset)) {
          note("unused entry differs");
        }
      }
    }
  }
  return differences;
}

// Lookups beside updates

UpdateScoreboard::UpdateScoreboard(UpdateModel& model)
    : model_(model),
      lookups_(model.config().p().tenants),
      exact_reads_(model.config().p().tenants, 0),
      low_reads_(model.config().p().tenants, 0),
      high_reads_(model.config().p().tenants, 0) {}

void UpdateScoreboard::lookup_accepted(const LookupRequest& request) {
  const Config& config = model_.config();
  if (request.tenant >= config.p().tenants) return;
  LookupState state;
  state.request = request;
  state.admission = admission_of(config, request.tenant);
  state.before = predict(config, model_.filters(), model_.memory(), request, state.admission);
  state.first_update = responded_;
  const unsigned family = request.family & 1;
  for (const BankConfig& bank : config.tenant[request.tenant].bank) {
    for (unsigned slot = 0; slot < config.p().banks; ++slot) {
      const unsigned length = bank.family[family].lengths[slot];
      if (length == kLenUnused || state.routes.count(length)) continue;
      state.routes[length] = model_.route(request.tenant, family, length, request.key);
    }
  }
  lookups_[request.tenant].push_back(state);
}

std::string UpdateScoreboard::result(uint64_t word) {
  const Result got = Result::unpack(word);
  if (got.tenant >= lookups_.size()) return "result of tenant " + std::to_string(got.tenant);
  std::deque<LookupState>& queue = lookups_[got.tenant];
  if (queue.empty()) return "unexpected result: " + to_string(got);
  const LookupState state = queue.front();
  queue.pop_front();
  const Config& config = model_.config();
  const unsigned tenant = got.tenant;
  const unsigned family = state.request.family & 1;

  // Exact when no update overlaps
  const uint64_t last_update = updates_.size();
  if (state.first_update == last_update) {
    exact_++;
    exact_reads_[tenant] += state.before.reads.size();
    if (state.before.result == got) return "";
    return "result " + to_string(got) + ", expected " + to_string(state.before.result) +
           " (no update overlaps)";
  }
  overlapped_++;

  // Route changes of the overlapping updates that cover the key. A command
  // that failed changes no route (interface specification, "Checks and
  // statuses" and the spare refusal of "Update ordering rules"), so an ADD
  // known to have failed is left out, and one that has not responded yet
  // may still fail.
  struct Change {
    unsigned length;
    std::optional<uint32_t> nexthop;
    bool remove;
    uint64_t sequence;
    bool outcome_unknown;  // an ADD without its response yet
  };
  bool switched = false;
  unsigned same_tenant = 0;
  std::vector<Change> changes;
  for (uint64_t i = state.first_update; i < last_update; ++i) {
    const UpdateCommand& c = updates_[i].command;
    if (c.tenant != tenant) continue;
    same_tenant++;
    const UpdateOp op = static_cast<UpdateOp>(c.op);
    if (op == UpdateOp::EpochSwitch) switched = true;
    if ((op != UpdateOp::Add && op != UpdateOp::Delete) || (c.family & 1) != family) continue;
    if (c.length > 128 || state.request.key.masked(c.length) != c.prefix.masked(c.length)) continue;
    const bool remove = op == UpdateOp::Delete;
    const bool responded = i < plans_.size();
    if (!remove && responded && plans_[i].status != UpdateStatus::Ok) continue;
    changes.push_back({c.length, remove ? std::nullopt : std::optional<uint32_t>(c.nexthop & 0xFFFFFF), remove, i,
                       !remove && !responded});
  }

  // Each change may or may not be seen, except that a lookup that sees a
  // DELETE also sees every earlier change of the tenant, since a DELETE waits
  // until those have retired and for the lookups admitted before then. With
  // failures, each held ADD whose outcome is not known yet may also have
  // changed nothing; such states are tried only when no other one matches,
  // and the sequences that they take as failed are kept with them.
  std::vector<std::map<unsigned, std::optional<uint32_t>>> states;
  std::vector<std::pair<std::map<unsigned, std::optional<uint32_t>>, std::vector<uint64_t>>> failure_states;
  if (changes.size() <= 12) {
    for (uint32_t mask = 0; mask < (1u << changes.size()); ++mask) {
      bool closed = true;
      for (size_t d = 0; d < changes.size() && closed; ++d) {
        if (!changes[d].remove || !((mask >> d) & 1)) continue;
        closed = (mask & ((1u << d) - 1)) == ((1u << d) - 1);
      }
      if (!closed) continue;
      std::map<unsigned, std::optional<uint32_t>> routes = state.routes;
      std::vector<size_t> unknown;
      for (size_t i = 0; i < changes.size(); ++i) {
        if ((mask >> i) & 1) routes[changes[i].length] = changes[i].nexthop;
        if (((mask >> i) & 1) && changes[i].outcome_unknown) unknown.push_back(i);
      }
      states.push_back(routes);
      if (unknown.empty() || unknown.size() > 8) continue;
      for (uint32_t failed = 1; failed < (1u << unknown.size()); ++failed) {
        std::map<unsigned, std::optional<uint32_t>> partial = state.routes;
        std::vector<uint64_t> assumed;
        for (size_t i = 0, u = 0; i < changes.size(); ++i) {
          if (!((mask >> i) & 1)) continue;
          if (u < unknown.size() && unknown[u] == i) {
            if ((failed >> u++) & 1) {
              assumed.push_back(changes[i].sequence);
              continue;
            }
          }
          partial[changes[i].length] = changes[i].nexthop;
        }
        failure_states.push_back({partial, assumed});
      }
    }
  } else {
    // Too many to enumerate: every length takes any of its values alone
    states.push_back(state.routes);
    for (const Change& change : changes) {
      for (size_t i = 0, n = states.size(); i < n; ++i) {
        std::map<unsigned, std::optional<uint32_t>> routes = states[i];
        routes[change.length] = change.nexthop;
        states.push_back(routes);
      }
      if (states.size() > 4096) break;
    }
  }

  // Results allowed in each bank the lookup may have been stamped with
  std::vector<Result> allowed;
  std::vector<unsigned> banks{state.admission.bank};
  if (switched && !state.admitted) banks.push_back(state.admission.bank ^ 1);
  auto longest = [&](unsigned bank, const std::map<unsigned, std::optional<uint32_t>>& routes) {
    const FamilyConfig& fc = config.tenant[tenant].bank[bank].family[family];
    Result option = got;
    option.status = fc.default_valid ? Status::Default : Status::Miss;
    option.length = 0;
    option.nexthop = fc.default_valid ? fc.default_nexthop & 0xFFFFFF : 0;
    for (unsigned slot = 0; slot < config.p().banks; ++slot) {
      const unsigned length = fc.lengths[slot];
      if (length == kLenUnused) continue;
      auto known = routes.find(length);
      if (known == routes.end() || !known->second) continue;
      option.status = Status::Hit;
      option.length = length;
      option.nexthop = *known->second;
      break;
    }
    return option;
  };
  if (!state.admission.enabled) {
    allowed.push_back(state.before.result);
  } else {
    for (unsigned bank : banks) {
      for (const auto& routes : states) allowed.push_back(longest(bank, routes));
    }
  }

  // Read bounds from the tables before and after, widened by three reads for
  // each overlapping command of the tenant
  Prediction after = predict(config, model_.filters(), model_.memory(), state.request, state.admission);
  if (state.before.result.status == Status::Error || after.result.status == Status::Error) {
    Result error = got;
    error.status = Status::Error;
    error.length = 0;
    error.nexthop = 0;
    allowed.push_back(error);
  }
  uint64_t low = std::min(state.before.reads.size(), after.reads.size());
  uint64_t high = std::max(state.before.reads.size(), after.reads.size());
  if (switched) {
    Admission other = state.admission;
    other.bank ^= 1;
    const Prediction flipped = predict(config, model_.filters(), model_.memory(), state.request, other);
    low = std::min<uint64_t>(low, flipped.reads.size());
    high = std::max<uint64_t>(high, flipped.reads.size());
  }
  low_reads_[tenant] += low > 3 * same_tenant ? low - 3 * same_tenant : 0;
  high_reads_[tenant] += high + 3 * same_tenant;

  for (const Result& option : allowed) {
    if (option.pack() == word) return "";
  }
  std::string message = "result " + to_string(got) + " is neither route before nor after the " +
                        std::to_string(last_update - state.first_update) + " overlapping update(s); allowed:";
  for (const Result& option : allowed) {
    message += " [" + std::string(to_string(option.status)) + " /" + std::to_string(option.length) + " " +
               std::to_string(option.nexthop) + "]";
  }

  // A result that only the failure of ADDs still in flight explains waits
  // for their responses
  if (state.admission.enabled) {
    Deferred deferred;
    for (unsigned bank : banks) {
      for (const auto& [routes, assumed] : failure_states) {
        if (longest(bank, routes).pack() == word) deferred.assumptions.push_back(assumed);
      }
    }
    if (!deferred.assumptions.empty()) {
      deferred.message = message + " (unless ADDs still in flight fail)";
      deferred_.push_back(deferred);
      return "";
    }
  }
  return message;
}

// A deferred result passes once every ADD of one of its assumptions has
// failed, and fails once each assumption holds an ADD that succeeded
std::vector<std::string> UpdateScoreboard::resolve_deferred() {
  std::vector<std::string> messages;
  for (auto it = deferred_.begin(); it != deferred_.end();) {
    bool satisfied = false;
    bool open = false;
    for (const std::vector<uint64_t>& assumed : it->assumptions) {
      bool refuted = false;
      bool known = true;
      for (uint64_t sequence : assumed) {
        if (sequence >= plans_.size()) {
          known = false;
        } else if (plans_[sequence].status == UpdateStatus::Ok) {
          refuted = true;
        }
      }
      if (!refuted && known) satisfied = true;
      if (!refuted && !known) open = true;
    }
    if (satisfied) {
      it = deferred_.erase(it);
    } else if (!open) {
      messages.push_back(it->message + ", and they succeeded");
      it = deferred_.erase(it);
    } else {
      ++it;
    }
  }
  return messages;
}

void UpdateScoreboard::update_accepted(const UpdateCommand& command) {
  const size_t sequence = updates_.size();
  updates_.push_back({command, sequence < presented_.size() ? presented_[sequence] : responded_});
}

std::vector<std::string> UpdateScoreboard::update_response(uint32_t word, const UpdateContext& given) {
  std::vector<std::string> messages;
  const UpdateResponse got = UpdateResponse::unpack(word);
  if (responded_ >= updates_.size()) {
    messages.push_back("update response with no command outstanding: " + to_string(got));
    return messages;
  }
  const uint64_t sequence = responded_++;
  const UpdateCommand& command = updates_[sequence].command;
  UpdateContext context = sequence < contexts.size() ? contexts[sequence] : given;

  // Any failure of the tenant, a refused spare included, that had not
  // responded before the ADD was first presented refuses its spare
  if (context.spare_refused < 0) {
    context.spare_refused = 0;
    for (uint64_t earlier = updates_[sequence].responded_at_present; earlier < sequence; earlier++) {
      if (updates_[earlier].command.tenant == command.tenant && plans_[earlier].status != UpdateStatus::Ok) {
        context.spare_refused = 1;
      }
    }
  }
  UpdatePlan plan = model_.plan(command, context);
  if (context.drain_busy == -1 && got.status == UpdateStatus::DrainBusy) {
    context.drain_busy = 1;
    plan = model_.plan(command, context);
  }
  model_.apply(command, plan);
  plans_.push_back(plan);
  if (!deferred_.empty()) messages = resolve_deferred();

  const Config& config = model_.config();
  for (uint64_t address : plan.reads) {
    const int tenant = tenant_of_address(config, address);
    if (tenant >= 0) exact_reads_[static_cast<unsigned>(tenant)]++;
  }

  const std::string what = to_string(command);
  if (got.tag != command.tag || got.tenant != (command.tenant & 0xF)) {
    messages.push_back("response " + to_string(got) + " out of order, expected tag " +
                       std::to_string(command.tag) + " for " + what);
    return messages;
  }
  if (got.status != plan.status) {
    messages.push_back("response " + to_string(got) + ", expected status " + to_string(plan.status) +
                       " for " + what);
  } else if (plan.step && got.step != *plan.step) {
    messages.push_back("response " + to_string(got) + ", expected step " + to_string(*plan.step) +
                       " for " + what);
  }
  if (got.reserved != 0) messages.push_back("response reserved bits set: " + to_string(got));
  return messages;
}

void UpdateScoreboard::mark_admitted(unsigned tenant) {
  for (LookupState& state : lookups_.at(tenant)) state.admitted = true;
}

size_t UpdateScoreboard::pending_lookups() const {
  size_t total = 0;
  for (const auto& queue : lookups_) total += queue.size();
  return total;
}

// Software's side

UpdateSoftware::UpdateSoftware(UpdateModel& model) : model_(model) {}

unsigned UpdateSoftware::bank_of(unsigned tenant, int bank) const {
  return bank < 0 ? model_.config().tenant.at(tenant).active_bank & 1 : static_cast<unsigned>(bank) & 1;
}

uint64_t UpdateSoftware::bucket_index(const Route& route, unsigned bank) const {
  const Config& config = model_.config();
  const FamilyConfig& fc = config.tenant.at(route.tenant).bank[bank & 1].family[route.family & 1];
  const uint64_t hash = lpm_hash(config.matrix, route.prefix, route.length, route.family & 1, fc.salt);
  return bucket_address(hash, fc) >> 6;
}

bool UpdateSoftware::filter_position(const Route& route, unsigned bank, unsigned& slot, unsigned& word,
                                     uint64_t& mask) const {
  const Config& config = model_.config();
  const FamilyConfig& fc = config.tenant.at(route.tenant).bank[bank & 1].family[route.family & 1];
  const int found = fc.slot_of(route.length);
  if (found < 0 || static_cast<unsigned>(found) >= config.p().banks) return false;
  const uint64_t hash = lpm_hash(config.matrix, route.prefix, route.length, route.family & 1, fc.salt);
  const FilterProbe probe = filter_probe(hash, fc);
  slot = static_cast<unsigned>(found);
  word = probe.word;
  mask = probe.mask();
  return true;
}

void UpdateSoftware::count_existing(const std::vector<Route>& routes, unsigned bank) {
  for (const Route& route : routes) {
    unsigned slot = 0;
    unsigned word = 0;
    uint64_t mask = 0;
    if (!filter_position(route, bank, slot, word, mask)) continue;
    auto key = std::make_pair(slot, word);
    if (!words_.count(key)) words_[key] = 0;
    std::array<uint32_t, 64>& counts = counts_[key];
    for (unsigned b = 0; b < 64; ++b) {
      if ((mask >> b) & 1) counts[b]++;
    }
    words_[key] |= mask;
  }
}

UpdateCommand UpdateSoftware::add(const Route& input, int bank_select) {
  const unsigned bank = bank_of(input.tenant, bank_select);
  UpdateCommand command;
  command.op = static_cast<unsigned>(UpdateOp::Add);
  command.tag = next_tag++;
  command.tenant = input.tenant;
  command.family = input.family & 1;
  command.length = input.length;
  command.prefix = input.prefix.masked(input.length);
  command.nexthop = input.nexthop & 0xFFFFFF;
  const Route route = command.route();
  command.bucket = bucket_index(route, bank);

  // A spare when the bucket may be full by the time the command runs
  const Bucket primary = model_.memory().read(command.bucket << 6);
  const BucketHeader header = get_header(primary);
  unsigned free_entries = 0;
  for (unsigned index = 0; index < entries_per_bucket(route.family); ++index) {
    const bool unused = primary[entry_offset(route.family, index) + length_byte(route.family)] == kLenUnused;
    free_entries += !((header.entry_valid >> index) & 1) && unused;
  }
  if (!header.overflow_valid && free_entries <= 1) {
    const auto spare = allocate_spare(route.tenant);
    if (spare) {
      command.spare_valid = true;
      command.spare_bucket = *spare >> 6;
    }
  }

  unsigned slot = 0;
  unsigned word = 0;
  uint64_t mask = 0;
  if (filter_position(route, bank, slot, word, mask)) {
    auto key = std::make_pair(slot, word);
    if (!words_.count(key)) words_[key] = model_.filters().word(slot, word);
    std::array<uint32_t, 64>& counts = counts_[key];
    for (unsigned b = 0; b < 64; ++b) {
      if ((mask >> b) & 1) counts[b]++;
    }
    words_[key] |= mask;
    command.filter_valid = true;
    command.filter_bank = slot;
    command.filter_word = word;
    command.filter_data = words_[key];
    changes_[command.tag] = {slot, word, mask, +1};
  }
  return command;
}

UpdateCommand UpdateSoftware::remove(const Route& input, int bank_select) {
  const unsigned bank = bank_of(input.tenant, bank_select);
  UpdateCommand command;
  command.op = static_cast<unsigned>(UpdateOp::Delete);
  command.tag = next_tag++;
  command.tenant = input.tenant;
  command.family = input.family & 1;
  command.length = input.length;
  command.prefix = input.prefix.masked(input.length);
  command.bucket = bucket_index(command.route(), bank);
  unsigned slot = 0;
  unsigned word = 0;
  uint64_t mask = 0;
  if (filter_position(command.route(), bank, slot, word, mask)) {
    auto key = std::make_pair(slot, word);
    if (!words_.count(key)) words_[key] = model_.filters().word(slot, word);
    std::array<uint32_t, 64>& counts = counts_[key];
    for (unsigned b = 0; b < 64; ++b) {
      if (((mask >> b) & 1) && counts[b] > 0 && --counts[b] == 0) words_[key] &= ~(uint64_t{1} << b);
    }
    command.filter_valid = true;
    command.filter_bank = slot;
    command.filter_word = word;
    command.filter_data = words_[key];
    changes_[command.tag] = {slot, word, mask, -1};
  }
  return command;
}

void UpdateSoftware::undo(const UpdateCommand& command) {
  auto it = changes_.find(command.tag);
  if (it == changes_.end()) return;
  const auto [slot, word, mask, delta] = it->second;
  changes_.erase(it);
  auto key = std::make_pair(slot, word);
  std::array<uint32_t, 64>& counts = counts_[key];
  for (unsigned b = 0; b < 64; ++b) {
    if (!((mask >> b) & 1)) continue;
    if (delta > 0) {
      if (counts[b] > 0 && --counts[b] == 0) words_[key] &= ~(uint64_t{1} << b);
    } else if (counts[b]++ == 0) {
      words_[key] |= uint64_t{1} << b;
    }
  }
}

UpdateCommand UpdateSoftware::filter_write(unsigned tenant, unsigned family, unsigned slot, unsigned word,
                                           uint64_t data) {
  UpdateCommand command;
  command.op = static_cast<unsigned>(UpdateOp::FilterWrite);
  command.tag = next_tag++;
  command.tenant = tenant;
  command.family = family & 1;
  command.filter_valid = true;
  command.filter_bank = slot;
  command.filter_word = word;
  command.filter_data = data;
  return command;
}

UpdateCommand UpdateSoftware::epoch_switch(unsigned tenant) {
  UpdateCommand command;
  command.op = static_cast<unsigned>(UpdateOp::EpochSwitch);
  command.tag = next_tag++;
  command.tenant = tenant;
  return command;
}

std::vector<UpdateCommand> UpdateSoftware::fill_region(unsigned tenant, unsigned family, unsigned bank) {
  std::vector<UpdateCommand> commands;
  const FamilyConfig& fc = model_.config().tenant.at(tenant).bank[bank & 1].family[family & 1];
  const uint64_t size = uint64_t{1} << std::min(fc.region_log2, 40u);
  for (unsigned slot = 0; slot < model_.config().p().banks; ++slot) {
    if (fc.lengths[slot] == kLenUnused) continue;
    for (const auto& [key, value] : words_) {
      if (key.first != slot || key.second < fc.region_base || key.second >= fc.region_base + size) continue;
      commands.push_back(filter_write(tenant, family, slot, key.second, value));
    }
  }
  return commands;
}

uint64_t UpdateSoftware::word(unsigned slot, unsigned index) const {
  auto it = words_.find({slot, index});
  return it == words_.end() ? model_.filters().word(slot, index) : it->second;
}

std::optional<uint64_t> UpdateSoftware::allocate_spare(unsigned tenant) {
  const Config& config = model_.config();
  const TenantConfig& tc = config.tenant.at(tenant);
  if (tc.window_log2 < 6 || tc.window_log2 > 40) return std::nullopt;
  const uint64_t window_end = tc.window_base + (uint64_t{1} << tc.window_log2);
  auto it = cursor_.find(tenant);
  uint64_t cursor = it == cursor_.end() ? tc.window_base : it->second;
  while (cursor + kBucketBytes <= window_end) {
    if (!model_.spare_allowed(tenant, cursor)) {
      cursor += kBucketBytes;
      // Jump over a table in one step
      for (const BankConfig& bank : tc.bank) {
        for (const FamilyConfig& fc : bank.family) {
          const uint64_t end = fc.table_base + (uint64_t{64} << std::min(fc.table_log2, 34u));
          if (cursor > fc.table_base && cursor < end) cursor = end;
        }
      }
      continue;
    }
    if (model_.memory().contains(cursor) || handed_out_.count(cursor)) {
      cursor += kBucketBytes;
      continue;
    }
    handed_out_.insert(cursor);
    cursor_[tenant] = cursor + kBucketBytes;
    return cursor;
  }
  cursor_[tenant] = cursor;
  return std::nullopt;
}

}  // namespace swl
