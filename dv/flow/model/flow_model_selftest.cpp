// Self-test of the flow table model, with the fill measurement
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "flow_model.h"

using namespace swl::flow;

static unsigned failures = 0;
static unsigned checks = 0;

#define CHECK(condition)                                                  \
  do {                                                                    \
    checks++;                                                             \
    if (!(condition)) {                                                   \
      failures++;                                                         \
      std::printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #condition);    \
    }                                                                     \
  } while (0)

static Command make(unsigned opcode, unsigned tenant, const Key& key, uint64_t action = 0, unsigned tag = 0) {
  Command command;
  command.opcode = opcode;
  command.tenant = tenant;
  command.key = key;
  command.action = action;
  command.tag = tag;
  return command;
}

static void check_hash() {
  FlowModel model(FlowBuild::Small);
  std::mt19937_64 rng(1);
  model.randomize_matrices(rng);
  const FlowWays& ways = model.ways();

  // One set bit selects one row, and the hash is linear in {tenant, key}
  for (unsigned w = 0; w < kWays; w++) {
    CHECK(ways.index(w, 0, single_bit_key(5)) == ways.row(w, 5));
    CHECK(ways.index(w, 1, Key{}) == ways.row(w, 320));
    CHECK(ways.index(w, 8, Key{}) == ways.row(w, 323));
    CHECK(ways.index(w, 0, Key{}) == 0);
    Key a = random_key(rng);
    Key b = random_key(rng);
    Key c;
    for (unsigned i = 0; i < 5; i++) c.word[i] = a.word[i] ^ b.word[i];
    CHECK((ways.index(w, 3, a) ^ ways.index(w, 5, b)) == ways.index(w, 6, c));
    CHECK(ways.index(w, 0, random_key(rng)) < 1024);
  }
}

static void check_statuses() {
  FlowModel model(FlowBuild::Small);
  Key key = single_bit_key(7);

  CHECK(model.commit(make(OpBad, 0, key)).status == CmdBadOpcode);
  CHECK(model.commit(make(OpInsert, 0, key)).status == CmdDisabled);
  CHECK(model.commit(make(OpInsert, 9, key)).status == CmdDisabled);
  model.tenant(0).enable = true;
  CHECK(model.commit(make(OpUpdate, 0, key, 1)).status == CmdNotFound);
  CHECK(model.commit(make(OpDelete, 0, key)).status == CmdNotFound);

  Response inserted = model.commit(make(OpInsert, 0, key, 0x1234, 77));
  CHECK(inserted.status == CmdOk && inserted.way == 0 && inserted.index == 0 && inserted.moves == 0);
  CHECK(inserted.tag == 77 && inserted.seq == 5);
  CHECK(model.commit(make(OpInsert, 0, key, 0x99)).status == CmdExists);
  CHECK(model.lookup(0, key).status == LookupHit && model.lookup(0, key).action == 0x1234);
  CHECK(model.lookup(1, key).status == LookupDisabled);
  model.tenant(1).enable = true;
  CHECK(model.lookup(1, key).status == LookupMiss);

  CHECK(model.commit(make(OpUpdate, 0, key, 0x55)).status == CmdOk);
  CHECK(model.lookup(0, key).action == 0x55);
  model.tenant(0).entry_limit = 1;
  CHECK(model.commit(make(OpInsert, 0, single_bit_key(8))).status == CmdQuota);
  CHECK(model.commit(make(OpDelete, 0, key)).status == CmdOk);
  CHECK(model.entries(0) == 0 && model.lookup(0, key).status == LookupMiss);
  CHECK(model.stat(0, StatInsertFails) == 1 && model.stat(0, StatDeletes) == 1 && model.stat(0, StatInserts) == 1);
  CHECK(model.next_seq() == 10);
}

static void check_search() {
  // Zero rows put every key at index 0 of every way
  FlowModel model(FlowBuild::Small);
  model.tenant(0).enable = true;
  for (unsigned k = 0; k < 4; k++) {
    Response response = model.commit(make(OpInsert, 0, single_bit_key(k)));
    CHECK(response.status == CmdOk && response.way == k && response.index == 0);
  }
  Response full = model.commit(make(OpInsert, 0, single_bit_key(4)));
  CHECK(full.status == CmdFull);
  CHECK(model.last_placement().search_passes == 4 + 12 + 24 + 24);
  CHECK(model.err_status() == reg::kErrFull);

  // One move: way 1 of key 0 points to index 1
  FlowModel one(FlowBuild::Small);
  one.apb_write(reg::matrix(1, 0), 1, 0xf);
  one.tenant(0).enable = true;
  for (unsigned k = 0; k < 4; k++) one.commit(make(OpInsert, 0, single_bit_key(k)));
  Response moved = one.commit(make(OpInsert, 0, single_bit_key(4), 0x44));
  CHECK(moved.status == CmdOk && moved.moves == 1 && moved.way == 0 && moved.index == 0);
  auto key0 = one.location(0, single_bit_key(0));
  CHECK(key0 && key0->way == 1 && key0->index == 1);
  CHECK(one.consistent());

  // Two moves: key 5 sits on key 0's way 1 candidate and can go to (2,2)
  FlowModel two(FlowBuild::Small);
  two.apb_write(reg::matrix(1, 0), 1, 0xf);
  two.apb_write(reg::matrix(1, 5), 1, 0xf);
  two.apb_write(reg::matrix(2, 5), 2, 0xf);
  two.tenant(0).enable = true;
  for (unsigned k : {0, 1, 2, 3, 5}) two.commit(make(OpInsert, 0, single_bit_key(k)));
  auto key5 = two.location(0, single_bit_key(5));
  CHECK(key5 && key5->way == 1 && key5->index == 1);
  Response chain = two.commit(make(OpInsert, 0, single_bit_key(4)));
  CHECK(chain.status == CmdOk && chain.moves == 2 && chain.way == 0 && chain.index == 0);
  key0 = two.location(0, single_bit_key(0));
  key5 = two.location(0, single_bit_key(5));
  CHECK(key0 && key0->way == 1 && key0->index == 1);
  CHECK(key5 && key5->way == 2 && key5->index == 2);
  CHECK(two.last_placement().search_passes == 5);
  CHECK(two.consistent());
}

// The single-bit chains of the harness: rows of keys 0 and 5 to 8 lay the
// path (0,0) -> (1,1) -> (2,2) -> (3,3) -> (0,4) -> (1,5), so key 4 makes 1 to 5 moves
static void check_designed_chains() {
  const unsigned rows[][5] = {{0, 0, 1, 0, 0}, {5, 0, 1, 2, 0}, {6, 0, 1, 2, 3}, {7, 4, 1, 2, 3}, {8, 4, 5, 4, 4}};
  for (unsigned length = 1; length <= kMaxMoves; length++) {
    FlowModel model(FlowBuild::Large);
    for (const auto& row : rows) {
      for (unsigned w = 0; w < kWays; w++) model.apb_write(reg::matrix(w, row[0]), row[1 + w], 0xf);
    }
    model.tenant(0).enable = true;
    std::vector<unsigned> order = {0, 1, 2, 3};
    if (length >= 2) order.push_back(5);
    if (length >= 3) order.push_back(6);
    if (length >= 4) order.insert(order.end(), {8, 7});
    for (unsigned bit : order) CHECK(model.commit(make(OpInsert, 0, single_bit_key(bit))).status == CmdOk);
    if (length == 4) CHECK(model.commit(make(OpDelete, 0, single_bit_key(8))).status == CmdOk);
    Response response = model.commit(make(OpInsert, 0, single_bit_key(4)));
    CHECK(response.status == CmdOk && response.moves == length && response.way == 0 && response.index == 0);
    CHECK(model.consistent());
  }
}

// Every move of a random fill goes to a candidate of its key and leaves
// every key findable
static void check_random_moves(FlowBuild build) {
  std::mt19937_64 rng(11);
  FlowModel model(build);
  for (unsigned t = 0; t < model.params().tenants; t++) model.tenant(t).enable = true;
  model.randomize_matrices(rng);
  std::array<unsigned, kMaxMoves + 1> depth{};
  bool good = true;
  for (;;) {
    Command command = make(OpInsert, rng() % model.params().tenants, random_key(rng), rng());
    FlowWays before = model.ways();
    Response response = model.commit(command);
    if (response.status == CmdFull) break;
    depth[response.moves]++;
    const Placement& placement = model.last_placement();
    if (placement.chain.size() != response.moves) good = false;
    if (!placement.chain.empty() && before.at(placement.chain.front().to).valid) good = false;
    for (const Move& move : placement.chain) {
      const Slot& slot = before.at(move.from);
      if (before.index(move.to.way, slot.tenant, slot.key) != move.to.index) good = false;
    }
    if (before.index(response.way, command.tenant, command.key) != response.index) good = false;
  }
  CHECK(good);
  CHECK(model.consistent());
  for (unsigned m = 0; m <= kMaxMoves; m++) CHECK(depth[m] > 0);
}

static void check_registers() {
  FlowModel model(FlowBuild::Large);
  CHECK(model.apb_read(reg::kId).data == (16u | 12u << 8 | 1u << 28));
  CHECK(model.apb_read(reg::kSweepInterval).data == 64);
  CHECK(model.apb_read(reg::kWeights).data == 0x010f);
  CHECK(model.apb_read(reg::tenant(3, reg::kEntryLimit)).data == 16384);
  CHECK(model.apb_read(reg::tenant(3, reg::kQuota)).data == (16u | 256u << 16));
  CHECK(model.apb_read(0x0028).error);
  CHECK(model.apb_write(reg::kId, 1, 0xf).error);
  CHECK(model.apb_write(reg::kCtrl, 1, 0x3).error);
  CHECK(!model.apb_write(reg::kCtrl, 0xffffffff, 0xf).error);
  CHECK(model.apb_read(reg::kCtrl).data == 1);
  CHECK(!model.apb_write(reg::matrix(3, 323), 0xffff, 0xf).error);
  CHECK(model.apb_read(reg::matrix(3, 323)).data == 0xfff);
  CHECK(model.apb_write(reg::matrix(0, 324), 1, 0xf).error);
  CHECK(!model.apb_write(reg::tenant(0, reg::kTenantCtrl), 1, 0xf).error);
  CHECK(model.apb_write(reg::matrix(0, 0), 1, 0xf).error);
  CHECK(model.apb_write(reg::tenant(0, reg::kQuota), 255, 0xf).error);
  CHECK(!model.apb_write(reg::tenant(0, reg::kQuota), 16, 0xf).error);

  FlowModel small(FlowBuild::Small);
  CHECK(small.apb_read(reg::kId).data == (4u | 10u << 8 | 1u << 16 | 1u << 28));
  CHECK(small.apb_read(reg::tenant(4, reg::kTenantCtrl)).error);
  CHECK(small.apb_read(reg::matrix(0, 0)).data == 0);
}

static void check_fill(bool print) {
  const uint64_t seeds[] = {1, 2, 3, 4};
  for (FlowBuild build : {FlowBuild::Large, FlowBuild::Small}) {
    for (bool all : {false, true}) {
      double low = 1;
      double sum = 0;
      for (uint64_t seed : seeds) {
        FillFigure figure = measure_fill(build, all, seed);
        low = std::min(low, figure.fill);
        sum += figure.fill;
        if (print) {
          std::printf("fill %s %s seed %llu: %.2f%% (%u entries, depth 0-5: %u %u %u %u %u %u, %.2f passes per insert)\n",
                      build == FlowBuild::Large ? "large" : "small", all ? "all-tenants" : "one-tenant",
                      static_cast<unsigned long long>(seed), 100 * figure.fill, figure.inserted, figure.depth[0],
                      figure.depth[1], figure.depth[2], figure.depth[3], figure.depth[4], figure.depth[5],
                      double(figure.passes) / figure.inserted);
        }
      }
      std::printf("fill %s %s: mean %.2f%%, lowest %.2f%% (target 95%%)\n",
                  build == FlowBuild::Large ? "large" : "small", all ? "all-tenants" : "one-tenant",
                  100 * sum / 4, 100 * low);
      CHECK(low >= 0.95);
    }
  }
}

int main(int argc, char** argv) {
  bool verbose = argc > 1 && std::strcmp(argv[1], "-v") == 0;
  check_hash();
  check_statuses();
  check_search();
  check_designed_chains();
  check_random_moves(FlowBuild::Small);
  check_registers();
  check_fill(verbose);
  std::printf("flow model self-test: %u passed, %u failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
