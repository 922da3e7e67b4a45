#include <lz4.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vbic_lz4_dec.h"
#include "corpus_gen.h"
#include "verilated.h"

namespace {

constexpr int BLOCK = 1024;
constexpr int HOST = 0;
constexpr int PROMO = 1;
constexpr int SRC_HOST = 3;
constexpr int SRC_PROMO = 6;
constexpr int DRAM_BYTES = 1 << 22;
constexpr int MEM_LATENCY = 26;
constexpr int HOST_CREDITS = 32;
constexpr int PROMO_CREDITS = 16;
constexpr uint64_t JOB_WATCHDOG = 20000;
constexpr int ERR_STREAM = 7;
constexpr int ERR_HOST_MEM = 6;
constexpr int ERR_MIG_MEM = 11;

uint32_t rng_state = 1;

uint32_t rnd() {
  uint32_t x = rng_state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  rng_state = x;
  return x;
}

int rnd_range(int lo, int hi) { return lo + static_cast<int>(rnd() % static_cast<uint32_t>(hi - lo + 1)); }

// independent check of the end-of-block rules and offsets, with liblz4 for the data
bool reference_decode(const std::vector<uint8_t> &stream, uint8_t *out) {
  int decoded = LZ4_decompress_safe(reinterpret_cast<const char *>(stream.data()),
                                    reinterpret_cast<char *>(out), static_cast<int>(stream.size()), BLOCK);
  if (decoded != BLOCK) return false;
  size_t in = 0;
  int pos = 0;
  while (true) {
    if (in >= stream.size()) return false;
    int token = stream[in++];
    int lits = token >> 4;
    if (lits == 15) {
      int b;
      do {
        if (in >= stream.size()) return false;
        b = stream[in++];
        lits += b;
      } while (b == 255);
    }
    if (in + lits > stream.size() || pos + lits > BLOCK) return false;
    in += lits;
    pos += lits;
    if (in == stream.size()) return pos == BLOCK;
    if (in + 2 > stream.size()) return false;
    int offset = stream[in] | (stream[in + 1] << 8);
    in += 2;
    int mlen = (token & 15) + 4;
    if ((token & 15) == 15) {
      int b;
      do {
        if (in >= stream.size()) return false;
        b = stream[in++];
        mlen += b;
      } while (b == 255);
    }
    if (offset == 0 || offset > pos) return false;
    if (pos > BLOCK - 12 || pos + mlen > BLOCK - 5) return false;
    pos += mlen;
  }
}

struct Job {
  int cls = HOST;
  int tag = 0;
  int group = 0;
  uint64_t addr = 0;
  bool raw = false;
  bool urgent = false;
  bool mem_err = false;
  int align = -1;
  bool expect_ok = true;
  std::vector<uint8_t> stream;
  uint8_t expect[BLOCK];
  uint64_t submit_at = 0;
  uint64_t accepted = 0;
  uint64_t last_beat = 0;
  uint64_t first_line = 0;
  uint64_t last_line = 0;
  uint64_t done_at = 0;
  uint32_t lines = 0;
  bool done = false;
  bool failed = false;
  bool dropped = false;
};

struct Part {
  int src;
  int ctx;
  uint64_t addr;
  int first;
  int beats;
  int next;
  int total;
  uint64_t ready;
  bool err;
  Job *job;
};

struct Group {
  std::string name;
  int jobs = 0;
  int failures = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext *context) : context_(context), top_(new Vbic_lz4_dec{context}), dram_(DRAM_BYTES) {
    for (auto &b : dram_) b = static_cast<uint8_t>(rnd());
  }

  ~Bench() { top_->final(); }

  int add_group(const std::string &name) {
    groups_.push_back(Group{name, 0, 0});
    return static_cast<int>(groups_.size()) - 1;
  }

  // job from a 1 KB block, compressed by liblz4 unless raw
  Job *make_job(int group, int cls, const uint8_t *block, int accel) {
    auto job = std::make_unique<Job>();
    job->group = group;
    job->cls = cls;
    std::vector<uint8_t> packed(LZ4_compressBound(BLOCK));
    int size = accel <= 1 ? LZ4_compress_default(reinterpret_cast<const char *>(block),
                                                 reinterpret_cast<char *>(packed.data()), BLOCK,
                                                 static_cast<int>(packed.size()))
                          : LZ4_compress_fast(reinterpret_cast<const char *>(block),
                                              reinterpret_cast<char *>(packed.data()), BLOCK,
                                              static_cast<int>(packed.size()), accel);
    if (size <= 0 || size >= BLOCK) {
      job->raw = true;
      job->stream.assign(block, block + BLOCK);
      std::memcpy(job->expect, block, BLOCK);
      job->expect_ok = true;
    } else {
      job->stream.assign(packed.begin(), packed.begin() + size);
      job->expect_ok = reference_decode(job->stream, job->expect);
      if (!job->expect_ok || std::memcmp(job->expect, block, BLOCK) != 0) {
        std::printf("bench: liblz4 stream does not pass the reference check\n");
        job->failed = true;
      }
    }
    Job *raw_ptr = job.get();
    jobs_.push_back(std::move(job));
    return raw_ptr;
  }

  // job from a given stream, expected result from the reference
  Job *make_stream_job(int group, int cls, const std::vector<uint8_t> &stream) {
    auto job = std::make_unique<Job>();
    job->group = group;
    job->cls = cls;
    job->stream = stream;
    job->expect_ok = reference_decode(stream, job->expect);
    Job *raw_ptr = job.get();
    jobs_.push_back(std::move(job));
    return raw_ptr;
  }

  Job *make_raw_job(int group, int cls, const uint8_t *block, int align) {
    auto job = std::make_unique<Job>();
    job->group = group;
    job->cls = cls;
    job->raw = true;
    job->stream.assign(block, block + BLOCK);
    std::memcpy(job->expect, block, BLOCK);
    job->align = align;
    Job *raw_ptr = job.get();
    jobs_.push_back(std::move(job));
    return raw_ptr;
  }

  void place(Job *job) {
    if (job->addr == 0) {
      uint64_t start = (next_addr_ + 63) & ~63ull;
      start += static_cast<uint64_t>(rnd_range(0, 63));
      if (job->align >= 0) {
        start = ((next_addr_ + 63) & ~63ull) + static_cast<uint64_t>(job->align);
      } else if (rnd() % 4 == 0) {
        // end near a 4 KB boundary so the fetch is split
        uint64_t boundary = (start | 4095) + 1;
        uint64_t moved = boundary - static_cast<uint64_t>(rnd_range(1, static_cast<int>(job->stream.size())));
        if (moved >= start) start = moved;
      }
      job->addr = start;
      next_addr_ = start + job->stream.size() + 64;
      if (next_addr_ > DRAM_BYTES - 8192) next_addr_ = 4096;
    }
    std::memcpy(&dram_[job->addr], job->stream.data(), job->stream.size());
    lines_by_addr_[job->addr & ~63ull] = job;
  }

  void submit(Job *job, uint64_t when) {
    place(job);
    job->submit_at = when;
    job->tag = next_tag_[job->cls]++ & 0xff;
    pending_[job->cls].push_back(job);
    active_[job->cls][job->tag] = job;
    groups_[job->group].jobs++;
    outstanding_++;
  }

  void reset() {
    top_->i_rst_n = 0;
    top_->i_clk = 0;
    for (int i = 0; i < 5; i++) tick();
    top_->i_rst_n = 1;
  }

  // reset in mid-traffic, which also resets the memory and the destination of the lines
  void reset_in_traffic(int length) {
    for (int cls = 0; cls < 2; cls++) {
      for (Job *job : pending_[cls]) job->dropped = true;
      for (auto &entry : active_[cls]) entry.second->dropped = true;
      pending_[cls].clear();
      active_[cls].clear();
      credit_due_[cls].clear();
    }
    parts_.clear();
    outstanding_ = 0;
    top_->i_rst_n = 0;
    for (int i = 0; i < length; i++) tick();
    top_->i_rst_n = 1;
  }

  void run_for(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && outstanding_ > 0; i++) tick();
  }

  int outstanding() const { return outstanding_; }

  void fail_group(int group, const char *what) {
    std::printf("FAIL %s: %s\n", groups_[group].name.c_str(), what);
    groups_[group].failures++;
  }

  // run until every submitted job has completed
  bool run_until_idle(uint64_t limit) {
    uint64_t start = cycle_;
    while (outstanding_ > 0) {
      tick();
      if (cycle_ - start > limit) {
        std::printf("watchdog: %d jobs still open after %llu cycles\n", outstanding_,
                    static_cast<unsigned long long>(limit));
        for (int cls = 0; cls < 2; cls++) {
          for (auto &entry : active_[cls]) {
            Job *job = entry.second;
            job->failed = true;
            groups_[job->group].failures++;
          }
          active_[cls].clear();
          pending_[cls].clear();
        }
        outstanding_ = 0;
        return false;
      }
    }
    for (int i = 0; i < 20; i++) tick();
    return true;
  }

  uint64_t cycle() const { return cycle_; }
  const std::vector<Group> &groups() const { return groups_; }
  int assertion_errors() const { return context_->gotError() ? 1 : 0; }
  void set_stall(int percent) { stall_percent_ = percent; }

 private:
  void drive_jobs() {
    for (int cls = 0; cls < 2; cls++) {
      Job *job = nullptr;
      if (!pending_[cls].empty() && pending_[cls].front()->submit_at <= cycle_) job = pending_[cls].front();
      uint64_t word = 0;
      if (job != nullptr) {
        word = (job->addr & ((1ull << 36) - 1)) << 21;
        word |= static_cast<uint64_t>(job->raw ? BLOCK : job->stream.size()) << 10;
        word |= static_cast<uint64_t>(job->raw) << 9;
        word |= static_cast<uint64_t>(job->urgent) << 8;
        word |= static_cast<uint64_t>(job->tag);
      }
      if (cls == HOST) {
        top_->i_host_job_valid = job != nullptr;
        top_->i_host_job = word;
      } else {
        top_->i_promo_job_valid = job != nullptr;
        top_->i_promo_job = word;
      }
    }
  }

  void sample_jobs() {
    if (top_->i_host_job_valid && top_->o_host_job_ready) {
      pending_[HOST].front()->accepted = cycle_;
      pending_[HOST].pop_front();
    }
    if (top_->i_promo_job_valid && top_->o_promo_job_ready) {
      pending_[PROMO].front()->accepted = cycle_;
      pending_[PROMO].pop_front();
    }
  }

  // memory: accept requests, split at 4 KB, return beats after latency and random gaps
  void drive_memory() {
    top_->i_rd_req_ready = 0;
    for (int cls = 0; cls < 2; cls++) {
      if (((top_->o_rd_req_valid >> cls) & 1) && static_cast<int>(rnd() % 100) >= stall_percent_) {
        top_->i_rd_req_ready |= 1 << cls;
      }
    }
    top_->i_rd_valid = 0;
    top_->i_rd_info = 0;
    int best = -1;
    if (static_cast<int>(rnd() % 100) >= stall_percent_ / 2) {
      for (size_t i = 0; i < parts_.size(); i++) {
        if (parts_[i].ready <= cycle_ && (best < 0 || parts_[i].ready < parts_[best].ready)) best = static_cast<int>(i);
      }
    }
    if (best >= 0) {
      Part &part = parts_[best];
      uint64_t beat_addr = part.addr + 64ull * part.next;
      for (int w = 0; w < 16; w++) {
        uint32_t word = 0;
        for (int b = 0; b < 4; b++) word |= static_cast<uint32_t>(dram_[beat_addr + 4 * w + b]) << (8 * b);
        top_->i_rd_data[w] = word;
      }
      int index = part.first + part.next;
      bool err = part.err && part.next == 0;
      top_->i_rd_valid = 1;
      top_->i_rd_info = (static_cast<uint32_t>(part.src) << 18) | (static_cast<uint32_t>(part.ctx) << 10) |
                        (static_cast<uint32_t>(index) << 2) | (static_cast<uint32_t>(index == part.total) << 1) |
                        static_cast<uint32_t>(err);
      if (part.job != nullptr) part.job->last_beat = std::max(part.job->last_beat, cycle_);
      part.next++;
      if (part.next == part.beats) parts_.erase(parts_.begin() + best);
    }
  }

  void sample_memory() {
    for (int cls = 0; cls < 2; cls++) {
      if (!(((top_->o_rd_req_valid & top_->i_rd_req_ready) >> cls) & 1)) continue;
      int lsb = cls * 53;
      uint64_t fields = 0;
      for (int b = 0; b < 53; b++) {
        int bit = lsb + b;
        if ((top_->o_rd_req[bit >> 5] >> (bit & 31)) & 1) fields |= 1ull << b;
      }
      int ctx = static_cast<int>(fields & 0xff);
      int len = static_cast<int>((fields >> 9) & 0xff);
      uint64_t addr = fields >> 17;
      Job *job = nullptr;
      auto found = lines_by_addr_.find(addr);
      if (found != lines_by_addr_.end()) job = found->second;
      if (job == nullptr || job->cls != cls || job->dropped) {
        std::printf("memory: request at 0x%llx matches no job\n", static_cast<unsigned long long>(addr));
        fatal_ = true;
        continue;
      }
      int beats = len + 1;
      int first_part = beats;
      uint64_t to_boundary = (4096 - (addr & 4095)) / 64;
      if (to_boundary < static_cast<uint64_t>(beats)) first_part = static_cast<int>(to_boundary);
      int src = cls == HOST ? SRC_HOST : SRC_PROMO;
      uint64_t ready = cycle_ + MEM_LATENCY + static_cast<uint64_t>(rnd_range(0, 12));
      parts_.push_back(Part{src, ctx, addr, 0, first_part, 0, len, ready, job->mem_err, job});
      if (first_part < beats) {
        uint64_t ready2 = cycle_ + MEM_LATENCY + static_cast<uint64_t>(rnd_range(0, 12));
        parts_.push_back(Part{src, ctx, addr + 64ull * first_part, first_part, beats - first_part, 0, len, ready2,
                              false, job});
      }
    }
  }

  void drive_credits() {
    top_->i_credit = 0;
    for (int cls = 0; cls < 2; cls++) {
      if (!credit_due_[cls].empty() && credit_due_[cls].front() <= cycle_) {
        credit_due_[cls].pop_front();
        top_->i_credit |= 1 << cls;
      }
    }
  }

  void fail(Job *job, const char *what) {
    if (!job->failed) {
      groups_[job->group].failures++;
      std::printf("FAIL %s: class %d tag %d: %s (cycle %llu)\n", groups_[job->group].name.c_str(), job->cls, job->tag,
                  what, static_cast<unsigned long long>(cycle_));
    }
    job->failed = true;
  }

  void sample_outputs() {
    if (top_->o_line_valid) {
      const auto &line = top_->o_line;
      int index = static_cast<int>(line[16] & 15);
      int tag = static_cast<int>((line[16] >> 4) & 0xff);
      int cls = static_cast<int>((line[16] >> 12) & 1);
      auto found = active_[cls].find(tag);
      if (found == active_[cls].end()) {
        std::printf("line for unknown job class %d tag %d\n", cls, tag);
        fatal_ = true;
      } else {
        Job *job = found->second;
        if (job->lines & (1u << index)) fail(job, "line delivered twice");
        if (job->lines == 0) job->first_line = cycle_;
        job->lines |= 1u << index;
        job->last_line = cycle_;
        if (job->expect_ok) {
          for (int q = 0; q < 64; q++) {
            uint8_t got = static_cast<uint8_t>(line[q / 4] >> (8 * (q % 4)));
            if (got != job->expect[index * 64 + q]) {
              char text[96];
              std::snprintf(text, sizeof(text), "line %d byte %d is 0x%02x, expected 0x%02x", index, q, got,
                            job->expect[index * 64 + q]);
              fail(job, text);
              break;
            }
          }
        }
      }
      credit_due_[cls].push_back(cycle_ + static_cast<uint64_t>(rnd_range(1, 6)));
    }

    if (top_->o_done_valid) {
      int done = top_->o_done;
      int code = done & 15;
      bool ok = (done >> 4) & 1;
      int tag = (done >> 5) & 0xff;
      int cls = (done >> 13) & 1;
      auto found = active_[cls].find(tag);
      if (found == active_[cls].end()) {
        std::printf("completion for unknown job class %d tag %d\n", cls, tag);
        fatal_ = true;
      } else {
        Job *job = found->second;
        job->done = true;
        job->done_at = cycle_;
        bool expect_ok = job->expect_ok && !job->mem_err;
        if (ok != expect_ok) {
          char text[96];
          std::snprintf(text, sizeof(text), "completed %s (code %d), expected %s", ok ? "ok" : "with error", code,
                        expect_ok ? "ok" : "an error");
          fail(job, text);
        }
        if (ok && job->lines != 0xffffu) fail(job, "completed before all sixteen lines");
        if (!ok) {
          uint64_t err = top_->o_err;
          int cause = static_cast<int>(err >> 54);
          int id_tag = static_cast<int>(err & 0xff);
          int expect_cause = job->mem_err ? (cls == HOST ? ERR_HOST_MEM : ERR_MIG_MEM) : ERR_STREAM;
          if (!top_->o_err_valid || cause != expect_cause || id_tag != tag) fail(job, "missing or wrong error record");
        }
        active_[cls].erase(found);
        outstanding_--;
      }
    }
  }

  // inputs change before the falling edge, at which some RAM wrappers take them
  void tick() {
    if (top_->i_rst_n) {
      drive_jobs();
      drive_memory();
      drive_credits();
    } else {
      top_->i_host_job_valid = 0;
      top_->i_promo_job_valid = 0;
      top_->i_rd_valid = 0;
      top_->i_rd_req_ready = 0;
      top_->i_credit = 0;
      top_->i_promo_urgent = 0;
    }
    top_->eval();
    top_->i_clk = 0;
    top_->eval();
    reset_cycles_ = top_->i_rst_n ? 0 : reset_cycles_ + 1;
    if (reset_cycles_ > 1 && (top_->o_host_job_ready || top_->o_promo_job_ready || top_->o_rd_req_valid ||
                              top_->o_line_valid || top_->o_done_valid || top_->o_err_valid)) {
      std::printf("reset: a ready or valid output is asserted in reset (cycle %llu)\n",
                  static_cast<unsigned long long>(cycle_));
      fatal_ = true;
    }
    if (top_->i_rst_n) {
      sample_jobs();
      sample_memory();
      sample_outputs();
    }
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
    if (fatal_ || context_->gotFinish()) {
      std::printf("bench stopped at cycle %llu\n", static_cast<unsigned long long>(cycle_));
      std::printf("0 passed, 1 failed\n");
      std::exit(1);
    }
  }

  VerilatedContext *context_;
  std::unique_ptr<Vbic_lz4_dec> top_;
  std::vector<uint8_t> dram_;
  std::vector<std::unique_ptr<Job>> jobs_;
  std::vector<Group> groups_;
  std::deque<Job *> pending_[2];
  std::map<int, Job *> active_[2];
  std::map<uint64_t, Job *> lines_by_addr_;
  std::deque<Part> parts_;
  std::deque<uint64_t> credit_due_[2];
  uint64_t cycle_ = 0;
  uint64_t next_addr_ = 4096;
  int next_tag_[2] = {0, 0};
  int outstanding_ = 0;
  int stall_percent_ = 10;
  int reset_cycles_ = 0;
  bool fatal_ = false;
};

// block generators
void random_block(uint8_t *block) {
  int mode = rnd_range(0, 3);
  int alphabet = mode == 0 ? 256 : mode == 1 ? 16 : mode == 2 ? 4 : 2;
  for (int i = 0; i < BLOCK; i++) block[i] = static_cast<uint8_t>(rnd() % alphabet);
  int copies = rnd_range(0, 40);
  for (int c = 0; c < copies; c++) {
    int length = rnd_range(4, 80);
    int to = rnd_range(1, BLOCK - length);
    int from = rnd_range(0, to - 1);
    for (int i = 0; i < length; i++) block[to + i] = block[from + i];
  }
}

void period_block(uint8_t *block, int period) {
  uint8_t pattern[16];
  for (int i = 0; i < period; i++) pattern[i] = static_cast<uint8_t>(rnd());
  for (int i = 0; i < BLOCK; i++) block[i] = pattern[i % period];
  int breaks = rnd_range(0, 6);
  for (int b = 0; b < breaks; b++) {
    int at = rnd_range(0, BLOCK - 8);
    int length = rnd_range(1, 7);
    for (int i = 0; i < length; i++) block[at + i] = static_cast<uint8_t>(rnd());
  }
}

// hand-made stream: leading literals, then sequences of the given shape, then final literals
std::vector<uint8_t> shaped_stream(int lead, int literals, int match, int count, int tail, int min_offset) {
  std::vector<uint8_t> stream;
  int pos = 0;
  auto put_literals = [&](int n) {
    for (int i = 0; i < n; i++) stream.push_back(static_cast<uint8_t>(rnd()));
    pos += n;
  };
  auto put_offset = [&](int offset) {
    stream.push_back(static_cast<uint8_t>(offset & 0xff));
    stream.push_back(static_cast<uint8_t>(offset >> 8));
  };
  for (int s = 0; s < count; s++) {
    int lits = s == 0 ? lead : literals;
    stream.push_back(static_cast<uint8_t>((lits << 4) | (match - 4)));
    put_literals(lits);
    int limit = pos;
    int offset = limit <= min_offset ? rnd_range(1, limit) : rnd_range(min_offset, limit);
    put_offset(offset);
    pos += match;
  }
  if (tail >= 15) {
    stream.push_back(0xf0);
    stream.push_back(static_cast<uint8_t>(tail - 15));
  } else {
    stream.push_back(static_cast<uint8_t>(tail << 4));
  }
  put_literals(tail);
  return stream;
}

// sequence positions of a stream, for corruption
struct SequenceInfo {
  size_t token;
  size_t offset_at;
  int out_at_match;
};

std::vector<SequenceInfo> walk(const std::vector<uint8_t> &stream) {
  std::vector<SequenceInfo> list;
  size_t in = 0;
  int pos = 0;
  while (in < stream.size()) {
    size_t token_at = in;
    int token = stream[in++];
    int lits = token >> 4;
    if (lits == 15) {
      int b;
      do {
        b = stream[in++];
        lits += b;
      } while (b == 255);
    }
    in += lits;
    pos += lits;
    if (in >= stream.size()) break;
    size_t offset_at = in;
    in += 2;
    int mlen = (token & 15) + 4;
    if ((token & 15) == 15) {
      int b;
      do {
        b = stream[in++];
        mlen += b;
      } while (b == 255);
    }
    list.push_back(SequenceInfo{token_at, offset_at, pos});
    pos += mlen;
  }
  return list;
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());
  bench.reset();
  uint8_t block[BLOCK];
  uint8_t page[CORPUS_PAGE_BYTES];

  // measured decode rates, one job at a time without memory stalls, against the
  // 16 bytes per cycle of the output window: the block rate counts from the last input
  // beat to the last line, the steady rate the 15 lines after the first over the cycles
  // from the first line to the last
  constexpr double TARGET_RATE = 16.0;
  std::printf("%-10s %6s %8s %10s %8s %8s %7s %10s\n", "corpus", "blocks", "in bytes", "block cyc", "block",
              "steady", "target", "submit cyc");
  int measure = bench.add_group("measure");
  auto measure_one = [&](const char *name, std::vector<Job *> list) {
    uint64_t cycles = 0;
    uint64_t steady = 0;
    uint64_t total = 0;
    uint64_t input = 0;
    bench.set_stall(0);
    for (Job *job : list) {
      bench.submit(job, bench.cycle());
      bench.run_until_idle(JOB_WATCHDOG);
      cycles += job->last_line - job->last_beat;
      steady += job->last_line - job->first_line;
      total += job->last_line - job->submit_at;
      input += job->stream.size();
    }
    bench.set_stall(10);
    double blocks = static_cast<double>(list.size());
    double block_rate = BLOCK * blocks / static_cast<double>(cycles);
    double steady_rate = (BLOCK - 64) * blocks / static_cast<double>(steady);
    std::printf("%-10s %6zu %8.1f %10.1f %8.2f %8.2f %7.1f %10.1f%s\n", name, list.size(), input / blocks,
                cycles / blocks, block_rate, steady_rate, TARGET_RATE, total / blocks,
                steady_rate < TARGET_RATE ? "   steady rate below target" : "");
  };
  // the shaped blocks are drawn before any cycle runs, so they do not depend on the design's timing
  std::vector<Job *> sequences;
  std::vector<Job *> matches;
  for (int i = 0; i < 4; i++) sequences.push_back(bench.make_stream_job(measure, HOST, shaped_stream(4, 4, 5, 113, 7, 16)));
  for (int i = 0; i < 4; i++) matches.push_back(bench.make_stream_job(measure, HOST, shaped_stream(12, 0, 4, 250, 12, 32)));
  for (int kind = 0; kind < CORPUS_KINDS; kind++) {
    std::vector<Job *> list;
    for (int p = 0; p < 4; p++) {
      corpus_page(kind, 100 + p, page);
      for (int b = 0; b < 4; b++) list.push_back(bench.make_job(measure, HOST, page + b * BLOCK, 1));
    }
    measure_one(corpus_name(kind), list);
  }
  measure_one("seq4+5", sequences);
  measure_one("match4", matches);

  // random blocks, many jobs in flight on both classes
  int random_group = bench.add_group("random");
  for (int i = 0; i < 300; i++) {
    random_block(block);
    int cls = rnd() % 3 == 0 ? PROMO : HOST;
    bench.submit(bench.make_job(random_group, cls, block, rnd() % 4 == 0 ? rnd_range(2, 60) : 1),
                 bench.cycle() + rnd_range(0, 5000));
  }
  bench.run_until_idle(400000);

  // corpus pages, back to back
  int corpus_group = bench.add_group("corpus");
  for (int kind = 0; kind < CORPUS_KINDS; kind++) {
    for (int p = 0; p < 3; p++) {
      corpus_page(kind, 7 + p * 13 + kind, page);
      for (int b = 0; b < 4; b++) {
        bench.submit(bench.make_job(corpus_group, b == 0 ? HOST : PROMO, page + b * BLOCK, p == 2 ? 40 : 1),
                     bench.cycle());
      }
    }
  }
  bench.run_until_idle(200000);

  // short offsets overlapping their own output
  int overlap_group = bench.add_group("offsets 1-15");
  for (int period = 1; period <= 15; period++) {
    for (int r = 0; r < 3; r++) {
      period_block(block, period);
      bench.submit(bench.make_job(overlap_group, r == 1 ? PROMO : HOST, block, 1), bench.cycle());
    }
  }
  bench.run_until_idle(100000);

  // longest literal and match runs
  int long_group = bench.add_group("long runs");
  for (int r = 0; r < 4; r++) {
    for (int i = 0; i < BLOCK; i++) block[i] = i < 1000 - r * 7 ? static_cast<uint8_t>(rnd()) : 0;
    bench.submit(bench.make_job(long_group, HOST, block, 1), bench.cycle());
    std::memset(block, r, BLOCK);
    bench.submit(bench.make_job(long_group, PROMO, block, 1), bench.cycle());
  }
  bench.run_until_idle(50000);

  // only four-byte matches, and the text-like shape
  int shape_group = bench.add_group("shapes");
  for (int r = 0; r < 6; r++) {
    bench.submit(bench.make_stream_job(shape_group, r % 2, shaped_stream(12, 0, 4, 250, 12, r < 3 ? 1 : 32)),
                 bench.cycle());
    bench.submit(bench.make_stream_job(shape_group, HOST, shaped_stream(4, 4, 5, 113, 7, r < 3 ? 1 : 16)),
                 bench.cycle());
  }
  bench.run_until_idle(50000);

  // raw blocks at every alignment
  int raw_group = bench.add_group("raw align");
  for (int align = 0; align < 64; align++) {
    for (int i = 0; i < BLOCK; i++) block[i] = static_cast<uint8_t>(rnd());
    bench.submit(bench.make_raw_job(raw_group, align % 2, block, align), bench.cycle() + align * 10);
  }
  bench.run_until_idle(100000);

  // host jobs preempting promotions at random cycles
  int preempt_group = bench.add_group("preempt");
  uint64_t base = bench.cycle();
  for (int i = 0; i < 24; i++) {
    corpus_page(CORPUS_TEXT, 500 + i, page);
    bench.submit(bench.make_job(preempt_group, PROMO, page, 1), base);
  }
  for (int i = 0; i < 30; i++) {
    random_block(block);
    bench.submit(bench.make_job(preempt_group, HOST, block, 1), base + rnd_range(0, 3000));
  }
  bench.run_until_idle(100000);

  // urgent promotions ranked with host jobs
  int urgent_group = bench.add_group("urgent");
  base = bench.cycle();
  for (int i = 0; i < 12; i++) {
    corpus_page(CORPUS_POINTER, 900 + i, page);
    Job *job = bench.make_job(urgent_group, PROMO, page + 1024 * (i % 4), 1);
    job->urgent = i % 2 == 0;
    bench.submit(job, base + i * 40);
    corpus_page(CORPUS_FLOAT, 950 + i, page);
    bench.submit(bench.make_job(urgent_group, HOST, page, 1), base + i * 40 + 5);
  }
  bench.run_until_idle(100000);

  // corrupted streams
  auto text_stream = [&](int seed) {
    corpus_page(CORPUS_TEXT, seed, page);
    std::vector<uint8_t> packed(LZ4_compressBound(BLOCK));
    int size = LZ4_compress_default(reinterpret_cast<const char *>(page), reinterpret_cast<char *>(packed.data()),
                                    BLOCK, static_cast<int>(packed.size()));
    packed.resize(size);
    return packed;
  };
  struct Corruption {
    const char *name;
    int kind;
  };
  const Corruption corruptions[] = {{"offset before start", 0}, {"offset zero", 1},       {"length overrun", 2},
                                    {"truncated input", 3},     {"trailing match", 4},    {"random bytes", 5},
                                    {"memory error", 6}};
  auto liblz4_size = [&](const std::vector<uint8_t> &stream) {
    std::vector<uint8_t> out(BLOCK);
    return LZ4_decompress_safe(reinterpret_cast<const char *>(stream.data()), reinterpret_cast<char *>(out.data()),
                               static_cast<int>(stream.size()), BLOCK);
  };
  auto corrupt = [&](int kind, int r, std::vector<uint8_t> &stream) {
    auto sequences = walk(stream);
    const SequenceInfo &seq = sequences[rnd_range(0, static_cast<int>(sequences.size()) - 1)];
    switch (kind) {
      case 0: {
        int offset = seq.out_at_match + rnd_range(1, 40);
        stream[seq.offset_at] = static_cast<uint8_t>(offset & 0xff);
        stream[seq.offset_at + 1] = static_cast<uint8_t>(offset >> 8);
        break;
      }
      case 1:
        stream[seq.offset_at] = 0;
        stream[seq.offset_at + 1] = 0;
        break;
      case 2: {
        if (r % 2 == 0) {
          // a zero block whose match runs past the end
          std::vector<uint8_t> zero = {0x1f, 0x00, 0x01, 0x00, 0xff, 0xff, 0xff, 0xf3, 0x50, 0, 0, 0, 0, 0};
          zero[7] = static_cast<uint8_t>(0xf4 + rnd_range(0, 10));
          stream = zero;
        } else {
          // a longer match pushes the output past 1 KB without moving any later field
          int match = stream[seq.token] & 15;
          if (match < 15) stream[seq.token] = static_cast<uint8_t>(stream[seq.token] + rnd_range(1, 15 - match));
        }
        break;
      }
      case 3:
        stream.resize(stream.size() - static_cast<size_t>(rnd_range(1, 40)));
        break;
      case 4: {
        size_t cut = sequences.back().offset_at + 2;
        stream.resize(cut);
        break;
      }
      case 5: {
        int flips = rnd_range(1, 3);
        for (int f = 0; f < flips; f++) stream[rnd_range(0, static_cast<int>(stream.size()) - 1)] ^= 1 << rnd_range(0, 7);
        break;
      }
      default:
        break;
    }
  };

  // Every stream of kinds 0 to 4 must fail the reference, so a corruption that leaves a valid block is made again
  // from a fresh stream. liblz4's safe decoder accepts an offset of zero, which only the reference rejects.
  for (const auto &corruption : corruptions) {
    int group = bench.add_group(std::string("corrupt ") + corruption.name);
    int count = corruption.kind == 5 ? 80 : 12;
    bool must_fail = corruption.kind <= 4;
    int remade = 0;
    int liblz4_rejects = 0;
    int reference_rejects = 0;
    for (int r = 0; r < count; r++) {
      std::vector<uint8_t> stream;
      Job *job = nullptr;
      for (int attempt = 0; attempt < 64; attempt++) {
        stream = text_stream(3000 + r + 100 * attempt);
        corrupt(corruption.kind, r, stream);
        uint8_t scratch[BLOCK];
        if (!must_fail || !reference_decode(stream, scratch)) break;
        remade++;
      }
      if (liblz4_size(stream) != BLOCK) liblz4_rejects++;
      job = bench.make_stream_job(group, r % 3 == 0 ? PROMO : HOST, stream);
      if (!job->expect_ok) reference_rejects++;
      if (corruption.kind == 6) job->mem_err = true;
      if (must_fail && job->expect_ok) {
        std::printf("bench: corrupted stream '%s' %d is still valid after 64 attempts\n", corruption.name, r);
        bench.fail_group(group, "corrupted stream still valid");
      }
      bench.submit(job, bench.cycle() + r * 30);
    }
    std::printf("corrupt %s: %d streams, %d rejected by LZ4_decompress_safe, %d by the reference, %d remade\n",
                corruption.name, count, liblz4_rejects, reference_rejects, remade);
    bench.run_until_idle(100000);
  }

  // reset at random cycles with jobs, fetches and lines in flight, then a job in the first cycle after it
  int reset_group = bench.add_group("reset in traffic");
  int busy_resets = 0;
  for (int round = 0; round < 12; round++) {
    base = bench.cycle();
    for (int i = 0; i < 10; i++) {
      random_block(block);
      bench.submit(bench.make_job(reset_group, rnd() % 2 == 0 ? PROMO : HOST, block, 1), base + rnd_range(0, 300));
    }
    bench.run_for(static_cast<uint64_t>(rnd_range(20, 600)));
    if (bench.outstanding() > 0) busy_resets++;
    bench.reset_in_traffic(rnd_range(1, 6));
  }
  std::printf("reset in traffic: %d of 12 resets with jobs open\n", busy_resets);
  if (busy_resets < 10) bench.fail_group(reset_group, "too few resets with jobs open");
  base = bench.cycle();
  for (int i = 0; i < 8; i++) {
    random_block(block);
    bench.submit(bench.make_job(reset_group, i % 2 == 0 ? HOST : PROMO, block, 1), i < 2 ? base : base + i * 20);
  }
  bench.run_until_idle(50000);

  // result per group
  int passed = 0;
  int failed = 0;
  for (const auto &group : bench.groups()) {
    bool ok = group.failures == 0 && group.jobs > 0;
    std::printf("%-28s %4d jobs  %s\n", group.name.c_str(), group.jobs, ok ? "pass" : "FAIL");
    if (ok) {
      passed++;
    } else {
      failed++;
    }
  }
  if (bench.assertion_errors() != 0) {
    std::printf("assertion errors reported\n");
    failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
