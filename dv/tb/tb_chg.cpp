// ============================================================================
// tb_chg.cpp : member table reads under group commits
// ============================================================================
#include "tb_chg.h"

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

namespace reg = asl::reg;
using asl::kLanes;
using asl::kSlots;
using asl::kUplinks;

namespace {

// -------------------------------------------------------------- sizes
constexpr int kWords       = asl::kMemberMacros;
constexpr int kWordSlots   = kSlots / kWords;
constexpr int kTestGroups  = 8;
constexpr int kBusyTail    = 8;  // busy is set up to F+8 (section 6.2)
constexpr int kRounds      = 90;
constexpr int kRecent      = 16;
constexpr int kRecord      = 1 << 14;
constexpr int64_t kHang    = 20000;
constexpr std::array<uint8_t, kTestGroups> kGroupIds = {0, 37, 74, 111, 148, 185, 222, 255};

// -------------------------------------------------------------- slot contents
// Word w of test group i holds row rows[w], and slot 32w + j names uplink
// (j + 8 rows[w] + i) mod 64. The rows of a group are a permutation, so at
// one slot position the 64 pairs of group and word name 64 different
// uplinks. A read of another word, of another group or of a replaced row
// therefore gives another uplink on a hash decision.
using Rows = std::array<int, kWords>;

uint8_t slot_uplink(int group, const Rows& rows, int slot) {
  int word     = slot / kWordSlots;
  int position = slot % kWordSlots;
  return static_cast<uint8_t>((position + 8 * rows[word] + group) % kUplinks);
}

// -------------------------------------------------------------- keys by slot
// Fresh keys sorted by their H1 slot under the active seed, so that a
// lookup can be aimed at one slot or at one word.
class KeyPool {
 public:
  KeyPool(Env& env, uint32_t seed) : env_(env), seed_(seed) {}

  int slot_of(const Key& key) const { return static_cast<int>(asl::hash_h1(seed_, key) & 0xFF); }
  uint32_t seed() const { return seed_; }

  Key slot_key(int slot) {
    while (bucket_[slot].empty()) draw();
    Key key = bucket_[slot].back();
    bucket_[slot].pop_back();
    return key;
  }

  Key word_key(int word) {
    int first = static_cast<int>(env_.rand_below(kWordSlots));
    for (;;) {
      for (int k = 0; k < kWordSlots; k++) {
        int slot = word * kWordSlots + (first + k) % kWordSlots;
        if (!bucket_[slot].empty()) return slot_key(slot);
      }
      draw();
    }
  }

 private:
  static constexpr size_t kBucketKeys = 64;

  void draw() {
    Key key                  = env_.random_key();
    std::vector<Key>& bucket = bucket_[slot_of(key)];
    if (bucket.size() < kBucketKeys) bucket.push_back(key);
  }

  Env& env_;
  uint32_t seed_;
  std::array<std::vector<Key>, kSlots> bucket_;
};

// -------------------------------------------------------------- lane patterns
enum PatternKind : int { kWalk, kSameWord, kAlternate, kTwoGroups, kRuns, kMixed };

struct Pattern {
  int kind = kMixed;
  std::array<int, 2> group{};  // test group numbers, 0 to 7
  std::array<int, 2> word{};
  int span      = 1;  // cycles on one side (kAlternate, kTwoGroups)
  int hold      = 0;  // one free cycle in every `hold`, 0 for none
  int slot      = 0;  // kWalk: next slot
  int64_t step  = 0;
  int run_left  = 0;  // kRuns
  int run_group = 0;
  int run_word  = 0;
};

struct Lookup {
  bool valid = false;
  int group  = 0;
  int word   = 0;
  int slot   = -1;  // an exact slot, or -1 for any slot of the word
};

Lookup next_lookup(Pattern& pattern, Env& env) {
  Lookup look;
  look.valid   = true;
  int64_t step = pattern.step++;

  // free cycle of a held macro
  if (pattern.hold > 0 && step % pattern.hold == pattern.hold - 1) {
    if (env.chance(0.5)) {
      look.valid = false;
      return look;
    }
    look.group = pattern.group[0];
    look.word  = (pattern.word[0] + 1 + static_cast<int>(env.rand_below(kWords - 1))) % kWords;
    return look;
  }

  switch (pattern.kind) {
    case kWalk:
      look.group   = pattern.group[0];
      look.slot    = pattern.slot;
      look.word    = pattern.slot / kWordSlots;
      pattern.slot = (pattern.slot + 1) % kSlots;
      break;
    case kSameWord:
      look.group = pattern.group[0];
      look.word  = pattern.word[0];
      break;
    case kAlternate:
      look.group = pattern.group[0];
      look.word  = pattern.word[(step / pattern.span) & 1];
      break;
    case kTwoGroups:
      look.group = pattern.group[(step / pattern.span) & 1];
      look.word  = pattern.word[0];
      break;
    case kRuns:
      if (pattern.run_left == 0) {
        pattern.run_left  = 1 + static_cast<int>(env.rand_below(6));
        pattern.run_group = pattern.group[env.rand_below(2)];
        pattern.run_word  = static_cast<int>(env.rand_below(kWords));
      }
      pattern.run_left--;
      look.group = pattern.run_group;
      look.word  = pattern.run_word;
      break;
    default:
      if (env.chance(0.125)) {
        look.valid = false;
        break;
      }
      look.group = static_cast<int>(env.rand_below(kTestGroups));
      look.slot  = static_cast<int>(env.rand_below(kSlots));
      look.word  = look.slot / kWordSlots;
      break;
  }
  return look;
}

// -------------------------------------------------------------- macro use
struct MacroUse {
  bool valid    = false;
  uint8_t group = 0;
  int macro     = 0;
};

// The lane leaves macro m free for a commit of group g (section 6.2).
bool leaves_free(const MacroUse& now, const MacroUse& prev, int macro, uint8_t group) {
  if (!now.valid || now.macro != macro || now.group == group) return true;
  return prev.valid && prev.group == now.group && prev.macro == now.macro;
}

// -------------------------------------------------------------- rounds
enum Scene : int {
  kSceneWalk,
  kSceneSameWord,
  kSceneSameWordOther,
  kSceneWords34,
  kSceneWords07,
  kSceneTwoGroups,
  kSceneHeld,
  kSceneRuns,
  kSceneMixed,
  kScenes,
};

const char* scene_name(int scene) {
  static const char* const names[] = {
      "walk",   "same word",   "same word, other group committed",
      "words 3 and 4", "words 0 and 7", "one word of two groups",
      "one word of two groups, held", "runs", "mixed",
  };
  return names[scene];
}

enum Probe : int {
  kProbePoll,
  kProbeEdge,
  kProbeBackToBack,
  kProbeEditBusy,
  kProbeWaitReads,
  kProbes,
};

const char* probe_name(int probe) {
  static const char* const names[] = {"poll", "edge read", "back-to-back commit", "shadow edit while busy",
                                      "COMMIT_WAIT reads"};
  return names[probe];
}

struct Plan {
  int group    = 0;   // committed group
  int second   = 0;   // group of a back-to-back commit
  bool swap    = false;
  int swap_a   = 0;
  int swap_b   = 0;
  int hot_word = 0;   // word the lanes read most
  int lead     = 40;  // cycles of lookups between the shadow writes and the commit
};

struct Commit {
  int64_t cycle = -1;  // C
  int group     = 0;   // test group number
  int64_t free  = -1;  // F
  bool closed   = false;
};

// -------------------------------------------------------------- test
class WordTest {
 public:
  WordTest(Env& env, const char* name)
      : env_(env), name_(name), pool_(env, env.model().active_seed(1)), record_(kRecord) {
    for (auto& lane : recent_) lane.fill({Key(), -1});
  }

  void start();
  void run_round(int round);
  void stop() { env_.traffic = nullptr; }
  void report();

 private:
  // stimulus
  void drive(Env& env, asl::CycleIn& in);
  Plan plan_scene(int scene, int round);
  int other_group(int group) { return (group + 1 + static_cast<int>(env_.rand_below(kTestGroups - 1))) % kTestGroups; }

  // shadow and commit
  void write_word(int group, int word);
  void write_all(int group);
  void edit_whole(int group);
  void edit_swap(int group, int a, int b);
  void check_shadow(int group);
  void check_tables(int group);
  bool write_commit(int group, const char* what);
  bool write_commit_at(int group, int64_t setup, const char* what);

  // status reads
  bool busy_expected(int64_t cycle);
  int64_t free_cycle();
  void wait_free();
  bool check_busy(bool status_register, uint32_t value, int64_t data_cycle);
  bool read_busy(bool status_register);
  void poll_until_clear(bool status_register, bool wait_reads);
  uint32_t read_commit_wait();
  int64_t stimulus_free(const Commit& commit, int64_t upto) const;
  void close_commit(Commit& commit);

  std::string where() const;
  void fail(const std::string& text) { env_.fail(std::string(name_) + ": " + text + " (" + where() + ")"); }

  Env& env_;
  const char* name_;
  KeyPool pool_;

  std::array<Pattern, kLanes> pattern_{};
  std::array<std::array<std::pair<Key, int>, kRecent>, kLanes> recent_{};  // key and group * 8 + word
  std::array<int, kLanes> recent_next_{};
  std::vector<std::array<MacroUse, kLanes>> record_;

  std::array<Rows, kTestGroups> shadow_{};
  std::array<Rows, kTestGroups> committed_{};
  Commit current_;

  int round_ = -1;
  int scene_ = -1;
  int probe_ = -1;
  int walks_ = 0;
  int same_words_ = 0;
  int edge_count_ = 0;
  int back_count_ = 0;

  // what the stimulus reached
  std::array<std::bitset<kSlots>, kTestGroups> slots_seen_{};
  int64_t lookups_ = 0, reuses_ = 0, breaks_ = 0, repeats_ = 0;
  int64_t commits_ = 0, refused_ = 0, held_ = 0, served_ = 0, wait_total_ = 0;
  int64_t round_growth_ = 0;
  int64_t longest_ = 0, edge_busy_ = 0, edge_clear_ = 0, edits_busy_ = 0, wait_reads_ = 0, wait_moving_ = 0;
  std::array<int64_t, kScenes> scene_commits_{};
};

std::string WordTest::where() const {
  std::string text = "cycle " + std::to_string(env_.cycle());
  if (round_ >= 0)
    text += ", round " + std::to_string(round_) + ", " + scene_name(scene_) + ", " + probe_name(probe_);
  if (current_.cycle >= 0) {
    text += ", commit of group " + std::to_string(kGroupIds[current_.group]) + " in cycle C=" +
            std::to_string(current_.cycle);
    text += current_.free >= 0 ? ", first free cycle C+" + std::to_string(current_.free - current_.cycle)
                               : std::string(", first free cycle not yet reached");
  }
  return text;
}

// -------------------------------------------------------------- stimulus
void WordTest::drive(Env& env, asl::CycleIn& in) {
  const int64_t c = env.cycle();
  std::array<MacroUse, kLanes>& now        = record_[c & (kRecord - 1)];
  const std::array<MacroUse, kLanes>& prev = record_[(c - 1) & (kRecord - 1)];
  now = std::array<MacroUse, kLanes>{};

  for (int lane = 0; lane < kLanes; lane++) {
    Pattern& pattern = pattern_[lane];
    Lookup look      = next_lookup(pattern, env);
    if (!look.valid) continue;

    // now and then a recent flow of the same group and word again
    Key key;
    bool repeated = false;
    if (look.slot < 0 && pattern.kind != kMixed && env.chance(1.0 / 16)) {
      for (const auto& entry : recent_[lane]) {
        if (entry.second != look.group * kWords + look.word) continue;
        key      = entry.first;
        repeated = true;
        break;
      }
    }
    if (!repeated) key = look.slot >= 0 ? pool_.slot_key(look.slot) : pool_.word_key(look.word);
    repeats_ += repeated;
    recent_[lane][recent_next_[lane]] = {key, look.group * kWords + look.word};
    recent_next_[lane]                = (recent_next_[lane] + 1) % kRecent;

    int slot          = pool_.slot_of(key);
    asl::DescIn& desc = in.desc[lane];
    desc.valid = true;
    desc.key   = key;
    desc.group = kGroupIds[look.group];
    desc.leaf  = static_cast<uint16_t>(env.rand_below(1024));
    desc.len   = static_cast<uint16_t>(64 + env.rand_below(1400));
    now[lane]  = MacroUse{true, desc.group, slot / kWordSlots};

    lookups_++;
    slots_seen_[look.group].set(static_cast<size_t>(slot));
    if (prev[lane].valid && prev[lane].group == desc.group && prev[lane].macro == now[lane].macro)
      reuses_++;
    else if (prev[lane].valid && prev[lane].macro == now[lane].macro)
      breaks_++;
  }
}

Plan WordTest::plan_scene(int scene, int round) {
  Plan plan;
  plan.lead = 20 + static_cast<int>(env_.rand_below(60));
  for (int lane = 0; lane < kLanes; lane++) {
    pattern_[lane]      = Pattern();
    pattern_[lane].step = (round & 1) ? lane : 0;
  }
  int first  = static_cast<int>(env_.rand_below(kTestGroups));
  int second = other_group(first);
  int third  = other_group(first);
  while (third == second) third = other_group(first);
  int word   = static_cast<int>(env_.rand_below(kWords));

  switch (scene) {
    case kSceneWalk:
      // every slot of four groups, one lane each, from a random start
      for (int lane = 0; lane < kLanes; lane++) {
        pattern_[lane].kind     = kWalk;
        pattern_[lane].group[0] = (walks_ * kLanes + lane) % kTestGroups;
        pattern_[lane].slot     = static_cast<int>(env_.rand_below(kSlots));
      }
      walks_++;
      plan.group    = pattern_[round % kLanes].group[0];
      plan.second   = pattern_[(round + 1) % kLanes].group[0];
      plan.hot_word = word;
      plan.lead     = kSlots + 24;
      break;
    case kSceneSameWord:
      word = same_words_++ % kWords;
      for (auto& pattern : pattern_) {
        pattern.kind     = kSameWord;
        pattern.group[0] = first;
        pattern.word[0]  = word;
      }
      plan.group    = first;
      plan.second   = second;
      plan.hot_word = word;
      break;
    case kSceneSameWordOther:
      // lanes 0 to 2 reuse one word of another group, lane 3 reads the committed one
      for (int lane = 0; lane < kLanes; lane++) {
        pattern_[lane].kind     = kSameWord;
        pattern_[lane].group[0] = lane == kLanes - 1 ? second : first;
        pattern_[lane].word[0]  = word;
      }
      plan.group    = second;
      plan.second   = first;
      plan.hot_word = word;
      break;
    case kSceneWords34:
    case kSceneWords07:
      for (auto& pattern : pattern_) {
        pattern.kind     = kAlternate;
        pattern.group[0] = first;
        pattern.word     = scene == kSceneWords34 ? std::array<int, 2>{3, 4} : std::array<int, 2>{0, 7};
        pattern.span     = 1 + (round / kScenes) % 2;
      }
      plan.group    = first;
      plan.second   = second;
      plan.swap     = true;
      plan.swap_a   = pattern_[0].word[0];
      plan.swap_b   = pattern_[0].word[1];
      plan.hot_word = plan.swap_a;
      break;
    case kSceneTwoGroups:
      for (auto& pattern : pattern_) {
        pattern.kind    = kTwoGroups;
        pattern.group   = {first, second};
        pattern.word[0] = word;
        pattern.span    = 1 + (round / kScenes) % 2;
      }
      plan.group    = round % 2 ? first : second;
      plan.second   = round % 2 ? second : first;
      plan.hot_word = word;
      break;
    case kSceneHeld:
      // lanes 0 to 2 keep one macro from the commit of a third group, which
      // lane 3 reads in the same word
      for (int lane = 0; lane < kLanes; lane++) {
        Pattern& pattern = pattern_[lane];
        pattern.word[0]  = word;
        if (lane == kLanes - 1) {
          pattern.kind     = kSameWord;
          pattern.group[0] = third;
        } else {
          pattern.kind  = kTwoGroups;
          pattern.group = {first, second};
          pattern.hold  = 8 + static_cast<int>(env_.rand_below(17));
        }
      }
      plan.group    = third;
      plan.second   = first;
      plan.hot_word = word;
      break;
    case kSceneRuns:
      for (auto& pattern : pattern_) {
        pattern.kind  = kRuns;
        pattern.group = {first, second};
      }
      plan.group    = first;
      plan.second   = second;
      plan.swap     = true;
      plan.swap_a   = word;
      plan.swap_b   = (word + 1 + static_cast<int>(env_.rand_below(kWords - 1))) % kWords;
      plan.hot_word = word;
      break;
    default:
      plan.group    = first;
      plan.second   = second;
      plan.hot_word = word;
      break;
  }
  return plan;
}

// -------------------------------------------------------------- shadow writes
void WordTest::write_word(int group, int word) {
  env_.apb_write(reg::kWinAddr, (static_cast<uint32_t>(kGroupIds[group]) << ASL_WIN_ADDR_GROUP_SHIFT) |
                                    static_cast<uint32_t>(word * kWordSlots / 4));
  for (int quad = 0; quad < kWordSlots / 4; quad++) {
    uint32_t data = 0;
    for (int i = 0; i < 4; i++)
      data |= static_cast<uint32_t>(slot_uplink(group, shadow_[group], word * kWordSlots + quad * 4 + i)) << (8 * i);
    env_.apb_write(reg::kWinData, data);
  }
}

void WordTest::write_all(int group) {
  env_.apb_write(reg::kWinAddr, static_cast<uint32_t>(kGroupIds[group]) << ASL_WIN_ADDR_GROUP_SHIFT);
  for (int quad = 0; quad < kSlots / 4; quad++) {
    uint32_t data = 0;
    for (int i = 0; i < 4; i++)
      data |= static_cast<uint32_t>(slot_uplink(group, shadow_[group], quad * 4 + i)) << (8 * i);
    env_.apb_write(reg::kWinData, data);
  }
}

// A new row in every word, so that no slot of the group keeps its uplink.
void WordTest::edit_whole(int group) {
  Rows rows;
  for (int w = 0; w < kWords; w++) rows[w] = w;
  for (;;) {
    std::shuffle(rows.begin(), rows.end(), env_.rng);
    bool moved = true;
    for (int w = 0; w < kWords; w++) moved = moved && rows[w] != committed_[group][w];
    if (moved) break;
  }
  shadow_[group] = rows;
  write_all(group);
  check_shadow(group);
}

void WordTest::edit_swap(int group, int a, int b) {
  std::swap(shadow_[group][a], shadow_[group][b]);
  write_word(group, a);
  write_word(group, b);
  check_shadow(group);
}

// the testbench's own tables against the model's
void WordTest::check_shadow(int group) {
  for (int s = 0; s < kSlots; s++)
    if (env_.model().shadow_slot(kGroupIds[group], s) != slot_uplink(group, shadow_[group], s)) {
      fail("testbench shadow of group " + std::to_string(kGroupIds[group]) + " out of step with the model at slot " +
           std::to_string(s));
      return;
    }
}

void WordTest::check_tables(int group) {
  for (int s = 0; s < kSlots; s++)
    if (env_.model().group_slot(kGroupIds[group], s) != slot_uplink(group, committed_[group], s)) {
      fail("testbench member table of group " + std::to_string(kGroupIds[group]) +
           " out of step with the model at slot " + std::to_string(s));
      return;
    }
}

// -------------------------------------------------------------- commits
bool WordTest::busy_expected(int64_t cycle) {
  if (current_.cycle < 0 || cycle <= current_.cycle) return false;
  int64_t free = free_cycle();
  return free < 0 || cycle <= free + kBusyTail;
}

// F from the model, once it has stepped through it
int64_t WordTest::free_cycle() {
  if (current_.cycle >= 0 && current_.free < 0) {
    int64_t free = env_.model().commit_free_cycle();
    if (free > current_.cycle) {
      current_.free = free;
      int64_t own   = stimulus_free(current_, free);
      if (own != free)
        fail("first free cycle C+" + std::to_string(own - current_.cycle) + " from the stimulus record, C+" +
             std::to_string(free - current_.cycle) + " in the model");
    }
  }
  return current_.free;
}

void WordTest::wait_free() {
  while (free_cycle() < 0) {
    if (env_.cycle() > current_.cycle + kHang) {
      printf("ERROR cycle %lld: cycle watchdog expired, no first free cycle %lld cycles after the commit (%s)\n",
             static_cast<long long>(env_.cycle()), static_cast<long long>(kHang), where().c_str());
      printf("TEST FAIL watchdog\n");
      fflush(stdout);
      std::exit(1);
    }
    env_.run(1);
  }
}

// Latest first free cycle over every lane and macro, from the stimulus record.
int64_t WordTest::stimulus_free(const Commit& commit, int64_t upto) const {
  const uint8_t id = kGroupIds[commit.group];
  int64_t latest   = commit.cycle + 1;
  for (int lane = 0; lane < kLanes; lane++)
    for (int m = 0; m < kWords; m++) {
      int64_t t = commit.cycle + 1;
      for (; t <= upto; t++)
        if (leaves_free(record_[t & (kRecord - 1)][lane], record_[(t - 1) & (kRecord - 1)][lane], m, id)) break;
      if (t > upto) return -1;
      latest = std::max(latest, t);
    }
  return latest;
}

bool WordTest::write_commit(int group, const char* what) {
  const int64_t setup = env_.cycle();
  const bool expect   = !busy_expected(setup);
  bool accepted = env_.apb_write(reg::kCommit, kGroupIds[group] | (ASL_COMMIT_OP_COMMIT << ASL_COMMIT_OP_SHIFT));
  if (accepted != expect)
    fail(std::string(what) + " commit of group " + std::to_string(kGroupIds[group]) + " set up in cycle " +
         std::to_string(setup) + (accepted ? " accepted" : " refused") + ", busy " +
         (expect ? "clear" : "set") + " in that cycle by the model");
  if (!accepted) {
    refused_++;
    return false;
  }

  // the write's access phase ends in C = setup + 1
  if (current_.cycle >= 0) close_commit(current_);
  current_ = Commit{setup + 1, group, -1, false};
  if (env_.model().last_commit_cycle() != current_.cycle)
    fail("model took the commit in cycle " + std::to_string(env_.model().last_commit_cycle()));
  committed_[group] = shadow_[group];
  check_tables(group);
  commits_++;
  scene_commits_[scene_ < 0 ? kSceneMixed : scene_]++;
  return true;
}

bool WordTest::write_commit_at(int group, int64_t setup, const char* what) {
  if (env_.cycle() > setup) fail(std::string(what) + " commit planned for cycle " + std::to_string(setup) + " missed");
  while (env_.cycle() < setup) env_.run(1);
  return write_commit(group, what);
}

// Lookups of the group between C+1 and F read the commit, and a wait
// longer than C+1 means a replica write was held behind a lane read.
void WordTest::close_commit(Commit& commit) {
  if (commit.closed || commit.free < 0) return;
  commit.closed    = true;
  const uint8_t id = kGroupIds[commit.group];
  for (int64_t t = commit.cycle + 1; t <= commit.free; t++)
    for (const MacroUse& use : record_[t & (kRecord - 1)]) served_ += use.valid && use.group == id;
  int64_t span = commit.free - commit.cycle;
  held_ += span > 1;
  longest_ = std::max(longest_, span);
  wait_total_ += span - 1;
  round_growth_ += span - 1;
}

// -------------------------------------------------------------- status reads
// Section 9.1: a read set up in cycle s takes its data in cycle s+1.
bool WordTest::check_busy(bool status_register, uint32_t value, int64_t data_cycle) {
  const char* field = status_register ? "STATUS.COMMIT_BUSY" : "COMMIT_STAT.busy";
  bool busy   = (value & (status_register ? ASL_STATUS_COMMIT_BUSY_MASK : ASL_COMMIT_STAT_BUSY_MASK)) != 0;
  bool expect = busy_expected(data_cycle);
  if (busy != expect)
    fail(std::string(field) + " read " + std::to_string(busy) + " with its data in cycle C+" +
         std::to_string(data_cycle - current_.cycle) + ", model " + std::to_string(expect) +
         " (busy from C+1 to F+8)");
  if (!status_register && data_cycle > current_.cycle) {
    uint32_t group = (value & ASL_COMMIT_STAT_GROUP_MASK) >> ASL_COMMIT_STAT_GROUP_SHIFT;
    if (group != kGroupIds[current_.group])
      fail("COMMIT_STAT last accepted group " + std::to_string(group) + ", expected " +
           std::to_string(kGroupIds[current_.group]));
  }
  if (current_.free >= 0 && data_cycle == current_.free + kBusyTail) edge_busy_++;
  if (current_.free >= 0 && data_cycle == current_.free + kBusyTail + 1) edge_clear_++;
  return busy;
}

bool WordTest::read_busy(bool status_register) {
  int64_t data_cycle = env_.cycle() + 1;
  uint32_t value     = env_.apb_read(status_register ? reg::kStatus : reg::kCommitStat);
  return check_busy(status_register, value, data_cycle);
}

void WordTest::poll_until_clear(bool status_register, bool wait_reads) {
  for (;;) {
    if (wait_reads) read_commit_wait();
    if (!read_busy(status_register)) return;
    if (env_.cycle() > current_.cycle + kHang) {
      printf("ERROR cycle %lld: cycle watchdog expired, commit busy %lld cycles after the commit (%s)\n",
             static_cast<long long>(env_.cycle()), static_cast<long long>(kHang), where().c_str());
      printf("TEST FAIL watchdog\n");
      fflush(stdout);
      std::exit(1);
    }
  }
}

// Section 9.2: a read taking its data in cycle d shows every event up to
// cycle d-4 and none after cycle d.
uint32_t WordTest::read_commit_wait() {
  int64_t data_cycle = env_.cycle() + 1;
  uint32_t value     = env_.apb_read(ASL_REG_CNT_COMMIT_WAIT);
  uint32_t low = 0, high = 0;
  if (!env_.model().counter_after(asl::kCntCommitWait, data_cycle - asl::kCountSeen, &low) ||
      !env_.model().counter_after(asl::kCntCommitWait, data_cycle, &high)) {
    fail("no model history for COMMIT_WAIT read with its data in cycle " + std::to_string(data_cycle));
    return value;
  }
  if (value < low || value > high)
    fail("COMMIT_WAIT read " + std::to_string(value) + " with its data in cycle " + std::to_string(data_cycle) +
         ", model " + std::to_string(low) + " to " + std::to_string(high));
  wait_reads_++;
  wait_moving_ += low != high;
  return value;
}

// -------------------------------------------------------------- test steps
void WordTest::start() {
  env_.traffic = [this](Env& env, asl::CycleIn& in) { drive(env, in); };

  // every group programmed and committed under mixed lookups, the first
  // commits landing on groups still uncommitted
  for (auto& pattern : pattern_) pattern.kind = kMixed;
  for (int group = 0; group < kTestGroups; group++) {
    for (int w = 0; w < kWords; w++) committed_[group][w] = w;
    edit_whole(group);
    if (write_commit(group, "first")) poll_until_clear(false, false);
  }
  wait_free();
  close_commit(current_);
}

void WordTest::run_round(int round) {
  round_ = round;
  scene_ = round % kScenes;
  probe_ = (round / kScenes) % kProbes;
  if (env_.model().active_seed(1) != pool_.seed()) fail("H1 seed changed under the key pool");

  Plan plan = plan_scene(scene_, round);
  if (plan.swap)
    edit_swap(plan.group, plan.swap_a, plan.swap_b);
  else
    edit_whole(plan.group);
  if (probe_ == kProbeBackToBack) edit_whole(plan.second);
  env_.run(plan.lead);

  // settled, so the read is exact
  const uint32_t wait_before = read_commit_wait();
  round_growth_              = 0;
  if (!write_commit(plan.group, "round")) return;

  switch (probe_) {
    case kProbePoll:
      env_.run(round % 3);
      poll_until_clear(round % 2, scene_ == kSceneHeld);
      break;
    case kProbeEdge: {
      // one read with its data at F+7 to F+10, on either register
      static const int kOffsets[] = {-1, 0, 1, 2};
      int offset           = kOffsets[edge_count_ % 4];
      bool status_register = (edge_count_ / 4) % 2;
      edge_count_++;
      wait_free();
      int64_t data_cycle = current_.free + kBusyTail + offset;
      if (env_.cycle() > data_cycle - 1) {
        fail("edge read planned for cycle " + std::to_string(data_cycle) + " missed");
      } else {
        while (env_.cycle() < data_cycle - 1) env_.run(1);
        uint32_t value = env_.apb_read(status_register ? reg::kStatus : reg::kCommitStat);
        if (!check_busy(status_register, value, data_cycle)) break;
      }
      poll_until_clear(status_register, false);
      break;
    }
    case kProbeBackToBack: {
      // refused with its setup at F+8 or F+7, then accepted at F+10 or F+9
      bool late = back_count_++ % 2 == 0;
      wait_free();
      int64_t refused_setup = current_.free + kBusyTail - (late ? 0 : 1);
      write_commit_at(plan.second, refused_setup, "refused");
      write_commit_at(plan.second, refused_setup + 2, "back-to-back");
      poll_until_clear(round % 2, false);
      break;
    }
    case kProbeEditBusy: {
      // The commit holds the slots of cycle C, so a swap written while busy
      // must not reach the lookups.
      int partner = plan.swap ? (plan.hot_word == plan.swap_a ? plan.swap_b : plan.swap_a)
                              : (plan.hot_word + 1 + static_cast<int>(env_.rand_below(kWords - 1))) % kWords;
      int64_t edit_done = env_.cycle() + 3;  // access cycle of the first WIN_DATA write
      edit_swap(plan.group, plan.hot_word, partner);
      wait_free();
      if (edit_done <= current_.free + kBusyTail) edits_busy_++;
      poll_until_clear(round % 2, false);
      break;
    }
    default:
      poll_until_clear(false, true);
      break;
  }

  // COMMIT_WAIT grows by F-C-1 for every commit of the round
  wait_free();
  while (env_.cycle() + 1 < current_.free + kBusyTail + asl::kCountSeen) env_.run(1);
  close_commit(current_);
  const uint32_t wait_after = read_commit_wait();
  if (static_cast<int64_t>(wait_after - wait_before) != round_growth_)
    fail("COMMIT_WAIT grew by " + std::to_string(wait_after - wait_before) + ", expected " +
         std::to_string(round_growth_) + " from F-C-1 of the round's commits");
}

void WordTest::report() {
  // the stimulus must have reached what the test is for
  for (int group = 0; group < kTestGroups; group++)
    if (!slots_seen_[group].all())
      env_.fail(std::string(name_) + ": stimulus looked up " + std::to_string(slots_seen_[group].count()) +
                " of the 256 slots of group " + std::to_string(kGroupIds[group]));
  auto need = [&](int64_t count, const char* what) {
    if (count == 0) env_.fail(std::string(name_) + ": stimulus made no " + what);
  };
  need(reuses_, "lookup reusing the previous word");
  need(breaks_, "lookup breaking a run in one macro");
  need(held_, "commit with a replica write held behind a lane read");
  need(served_, "lookup of a group between its commit and the first free cycle");
  need(refused_, "refused commit");
  need(edge_busy_, "busy read with its data at F+8");
  need(edge_clear_, "busy read with its data at F+9");
  need(edits_busy_, "shadow edit while busy");
  need(wait_moving_, "COMMIT_WAIT read while it counted");

  printf("%s: %lld commits (%lld refused while busy), %lld lookups (%lld reusing the previous word, %lld breaking "
         "a run in one macro, %lld repeated flows), %lld lookups of a group between its commit and F, %lld commits "
         "held (F-C up to %lld), COMMIT_WAIT +%lld, busy reads at F+8 %lld and at F+9 %lld, %lld shadow edits "
         "while busy, %lld COMMIT_WAIT reads (%lld while counting)\n",
         name_, static_cast<long long>(commits_), static_cast<long long>(refused_), static_cast<long long>(lookups_),
         static_cast<long long>(reuses_), static_cast<long long>(breaks_), static_cast<long long>(repeats_),
         static_cast<long long>(served_), static_cast<long long>(held_), static_cast<long long>(longest_),
         static_cast<long long>(wait_total_), static_cast<long long>(edge_busy_),
         static_cast<long long>(edge_clear_), static_cast<long long>(edits_busy_),
         static_cast<long long>(wait_reads_), static_cast<long long>(wait_moving_));
  printf("%s: commits by scene:", name_);
  for (int scene = 0; scene < kScenes; scene++)
    printf(" %s=%lld", scene_name(scene), static_cast<long long>(scene_commits_[scene]));
  printf("\n");
}

}  // namespace

// -------------------------------------------------------------- member word test
bool test_chg_words(Env& env) {
  const char* name = "chg_words";
  env.reset(4);
  env.run_release();

  WordTest test(env, name);
  test.start();
  env.wait_init_done();
  for (int round = 0; round < kRounds; round++) test.run_round(round);
  test.stop();
  test.report();
  return env.finish(name);
}

}  // namespace tb
