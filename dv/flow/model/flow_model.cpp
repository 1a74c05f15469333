// Flow table model: hashing, the cuckoo search and commits
#include "flow_model.h"

namespace swl::flow {

const FlowParams& flow_params(FlowBuild build) {
  static const FlowParams large{16, 4096, 12, 256, false, 0};
  static const FlowParams small{4, 1024, 10, 64, true, 1};
  static const FlowParams reduced{2, 256, 8, 32, false, 2};
  if (build == FlowBuild::Small) return small;
  if (build == FlowBuild::Reduced) return reduced;
  return large;
}

Key random_key(std::mt19937_64& rng) {
  Key key;
  for (uint64_t& word : key.word) word = rng();
  return key;
}

Key single_bit_key(unsigned bit) {
  Key key;
  key.set_bit(bit);
  return key;
}

const char* cmd_status_name(unsigned status) {
  static const char* names[] = {"OK", "EXISTS", "NOT_FOUND", "FULL", "QUOTA", "DISABLED", "BAD_OPCODE"};
  return status < 7 ? names[status] : "?";
}

// Ways and hashing

FlowWays::FlowWays(const FlowParams& params) : depth_(params.depth), index_mask_(params.depth - 1) {
  for (auto& way : slot_) way.assign(depth_, Slot{});
}

void FlowWays::set_row(unsigned way, unsigned row, uint32_t value) { matrix_[way][row] = value & index_mask_; }

void FlowWays::randomize_matrices(std::mt19937_64& rng) {
  for (unsigned w = 0; w < kWays; w++) {
    for (unsigned i = 0; i < kHashRows; i++) set_row(w, i, static_cast<uint32_t>(rng()));
  }
}

void FlowWays::clear() {
  for (auto& way : slot_) way.assign(depth_, Slot{});
}

unsigned FlowWays::index(unsigned way, unsigned tenant, const Key& key) const {
  uint32_t hash = 0;
  for (unsigned w = 0; w < 5; w++) {
    uint64_t bits = key.word[w];
    while (bits) {
      unsigned i = static_cast<unsigned>(__builtin_ctzll(bits));
      hash ^= matrix_[way][64 * w + i];
      bits &= bits - 1;
    }
  }
  for (unsigned i = 0; i < 4; i++) {
    if ((tenant >> i) & 1) hash ^= matrix_[way][kKeyBits + i];
  }
  return hash & index_mask_;
}

std::array<unsigned, kWays> FlowWays::candidates(unsigned tenant, const Key& key) const {
  std::array<unsigned, kWays> result;
  for (unsigned w = 0; w < kWays; w++) result[w] = index(w, tenant, key);
  return result;
}

std::optional<Location> FlowWays::find(unsigned tenant, const Key& key) const {
  auto candidate = candidates(tenant, key);
  for (unsigned w = 0; w < kWays; w++) {
    const Slot& slot = slot_[w][candidate[w]];
    if (slot.valid && slot.tenant == tenant && slot.key == key) return Location{w, candidate[w]};
  }
  return std::nullopt;
}

unsigned FlowWays::occupied() const {
  unsigned count = 0;
  for (const auto& way : slot_) {
    for (const Slot& slot : way) count += slot.valid;
  }
  return count;
}

Placement FlowWays::place(unsigned tenant, const Key& key) const {
  Placement result;
  auto candidate = candidates(tenant, key);
  for (unsigned w = 0; w < kWays; w++) {
    if (!slot_[w][candidate[w]].valid) {
      result.location = {w, candidate[w]};
      return result;
    }
  }

  // Breadth first over occupied slots, level 1 being the four candidates
  struct Node {
    Location location;
    int parent;
    unsigned level;
  };
  std::vector<Node> nodes;
  for (unsigned w = 0; w < kWays; w++) nodes.push_back({{w, candidate[w]}, -1, 1});

  for (size_t n = 0; n < nodes.size(); n++) {
    result.search_passes++;
    const Node node = nodes[n];
    const Slot& occupant = at(node.location);
    auto next = candidates(occupant.tenant, occupant.key);
    std::vector<Location> children;
    for (unsigned w = 0; w < kWays; w++) {
      if (w == node.location.way) continue;
      Location target{w, next[w]};

      // A slot on the node's own chain is skipped
      bool on_chain = false;
      for (int a = static_cast<int>(n); a >= 0; a = nodes[a].parent) {
        if (nodes[a].location == target) on_chain = true;
      }
      if (on_chain) continue;

      if (!at(target).valid) {
        std::vector<Location> path;
        for (int a = static_cast<int>(n); a >= 0; a = nodes[a].parent) path.push_back(nodes[a].location);
        // path runs from the deepest node back to the level-1 node
        result.chain.push_back({path[0], target});
        for (size_t k = 1; k < path.size(); k++) result.chain.push_back({path[k], path[k - 1]});
        result.location = path.back();
        result.moves = node.level;
        return result;
      }
      if (node.level < kMaxMoves) children.push_back(target);
    }
    for (const Location& child : children) nodes.push_back({child, static_cast<int>(n), node.level + 1});
  }
  result.status = CmdFull;
  return result;
}

// Commits

FlowModel::FlowModel(FlowBuild build) : build_(build), params_(flow_params(build)), ways_(params_) { reset(); }

void FlowModel::reset() {
  ways_ = FlowWays(params_);
  dictionary_.assign(params_.tenants, {});
  entries_.assign(params_.tenants, 0);
  TenantConfig config;
  config.entry_limit = kWays * params_.depth;
  config.guaranteed = params_.result_entries / params_.tenants;
  config.shared = params_.result_entries;
  tenant_.assign(params_.tenants, config);
  in_use_.assign(params_.tenants, 0);
  credits_.assign(params_.tenants, 0);
  tenant_stat_.assign(params_.tenants, {});
  tenant_hold_.assign(params_.tenants, {});
  global_stat_ = {};
  global_hold_ = {};
  next_seq_ = 0;
  ctrl_ = 0;
  err_status_ = 0;
  irq_mask_ = 0;
  err_tenant_ = 0;
  sweep_interval_ = 64;
  weights_ = 0x010f;
  last_placement_ = {};
}

void FlowModel::count_tenant(unsigned tenant, unsigned counter, uint64_t amount) {
  uint64_t& value = tenant_stat_[tenant][counter];
  value = (value + amount) & kStatMask;
}

void FlowModel::count_global(unsigned counter, uint64_t amount) {
  uint64_t& value = global_stat_[counter];
  value = (value + amount) & kStatMask;
}

void FlowModel::raise_error(unsigned cause, unsigned tenant) {
  err_status_ |= cause;
  err_tenant_ = tenant & 0xf;
}

Response FlowModel::commit(const Command& command) {
  Response response;
  response.tag = command.tag & 0xffff;
  response.tenant = command.tenant & 0xf;
  response.seq = next_seq_++;
  last_placement_ = {};

  unsigned tenant = command.tenant;
  if (command.opcode == OpBad) {
    response.status = CmdBadOpcode;
    return response;
  }
  if (tenant >= params_.tenants || !tenant_[tenant].enable) {
    response.status = CmdDisabled;
    return response;
  }
  count_global(StatPasses);

  auto found = ways_.find(tenant, command.key);
  if (command.opcode == OpUpdate || command.opcode == OpDelete) {
    if (!found) {
      response.status = CmdNotFound;
      return response;
    }
    response.way = found->way;
    response.index = found->index;
    Slot slot = ways_.at(*found);
    if (command.opcode == OpUpdate) {
      slot.action = command.action & kActionMask;
      ways_.write(*found, slot);
      dictionary_[tenant][command.key] = slot.action;
    } else {
      ways_.write(*found, Slot{});
      dictionary_[tenant].erase(command.key);
      entries_[tenant]--;
      count_tenant(tenant, StatDeletes);
    }
    return response;
  }

  // INSERT
  if (found) {
    response.status = CmdExists;
    response.way = found->way;
    response.index = found->index;
    return response;
  }
  if (entries_[tenant] >= tenant_[tenant].entry_limit) {
    response.status = CmdQuota;
    count_tenant(tenant, StatInsertFails);
    return response;
  }
  Placement placement = ways_.place(tenant, command.key);
  count_global(StatPasses, placement.search_passes);
  last_placement_ = placement;
  if (placement.status == CmdFull) {
    response.status = CmdFull;
    count_tenant(tenant, StatInsertFails);
    count_global(StatDepthFull);
    raise_error(reg::kErrFull, tenant);
    return response;
  }
  for (const Move& move : placement.chain) {
    ways_.write(move.to, ways_.at(move.from));
    count_global(StatMoves);
  }
  Slot slot;
  slot.valid = true;
  slot.tenant = tenant;
  slot.key = command.key;
  slot.action = command.action & kActionMask;
  ways_.write(placement.location, slot);
  dictionary_[tenant][command.key] = slot.action;
  entries_[tenant]++;
  count_tenant(tenant, StatInserts);
  count_global(StatDepth0 + placement.moves);
  response.way = placement.location.way;
  response.index = placement.location.index;
  response.moves = placement.moves;
  return response;
}

bool FlowModel::remove(Location location, unsigned tenant, Event* event) {
  if (location.way >= kWays || location.index >= params_.depth) return false;
  Slot slot = ways_.at(location);
  if (!slot.valid || slot.tenant != tenant) return false;
  Event result;
  result.key = slot.key;
  result.action = slot.action;
  result.tenant = tenant;
  result.way = location.way;
  result.index = location.index;
  result.seq = next_seq_++;
  ways_.write(location, Slot{});
  dictionary_[tenant].erase(slot.key);
  entries_[tenant]--;
  count_tenant(tenant, StatAged);
  count_global(StatPasses);
  if (event) *event = result;
  return true;
}

LookupResult FlowModel::lookup(unsigned tenant, const Key& key) const {
  LookupResult result;
  if (tenant >= params_.tenants) return result;
  if (!tenant_[tenant].enable) {
    result.status = LookupDisabled;
    return result;
  }
  auto found = value(tenant, key);
  if (found) {
    result.status = LookupHit;
    result.action = *found;
  }
  return result;
}

std::optional<uint64_t> FlowModel::value(unsigned tenant, const Key& key) const {
  if (tenant >= params_.tenants) return std::nullopt;
  auto it = dictionary_[tenant].find(key);
  if (it == dictionary_[tenant].end()) return std::nullopt;
  return it->second;
}

unsigned FlowModel::total_entries() const {
  unsigned total = 0;
  for (unsigned count : entries_) total += count;
  return total;
}

bool FlowModel::consistent() const {
  unsigned held = 0;
  for (unsigned t = 0; t < params_.tenants; t++) {
    if (dictionary_[t].size() != entries_[t]) return false;
    for (const auto& [key, action] : dictionary_[t]) {
      auto found = ways_.find(t, key);
      if (!found || ways_.at(*found).action != action) return false;
    }
    held += entries_[t];
  }
  return held == ways_.occupied();
}

void FlowModel::count_lookup(unsigned tenant, unsigned status) {
  if (tenant >= params_.tenants) return;
  count_tenant(tenant, StatLookups);
  if (status == LookupHit) count_tenant(tenant, StatHits);
  if (status == LookupMiss) count_tenant(tenant, StatMisses);
}

void FlowModel::count_bad_tenant(unsigned tenant) { raise_error(reg::kErrBadTenant, tenant); }

void FlowModel::count_credit_overflow(unsigned tenant) { raise_error(reg::kErrCreditOverflow, tenant); }

// Fill measurement

FillFigure measure_fill(FlowBuild build, bool all_tenants, uint64_t seed) {
  std::mt19937_64 rng(seed);
  FlowModel model(build);
  const FlowParams& params = model.params();
  for (unsigned t = 0; t < params.tenants; t++) model.tenant(t).enable = true;
  model.randomize_matrices(rng);

  FillFigure figure;
  for (;;) {
    Command command;
    command.tenant = all_tenants ? static_cast<unsigned>(rng() % params.tenants) : 0;
    command.key = random_key(rng);
    command.action = rng() & kActionMask;
    Response response = model.commit(command);
    if (response.status == CmdFull) {
      figure.depth[kMaxMoves + 1]++;
      break;
    }
    if (response.status != CmdOk) continue;
    figure.inserted++;
    figure.depth[response.moves]++;
    figure.passes += 1 + model.last_placement().search_passes;
  }
  figure.fill = double(figure.inserted) / (kWays * params.depth);
  return figure;
}

}  // namespace swl::flow
