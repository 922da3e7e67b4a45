#include <lz4.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vbic_lz4_enc.h"
#include "Vbic_lz4_enc___024root.h"
#include "corpus_gen.h"
#include "verilated.h"

namespace {

constexpr int BLOCK = 1024;
constexpr int PAGE = 4096;
constexpr int BLOCKS = 4;
constexpr int STAGE_BYTES = 3072;
constexpr int STAGE_LINES = 48;
constexpr int SRC_ENC = 4;
constexpr int SRC_HOST = 0;
constexpr int MEM_LATENCY = 26;
constexpr int ERR_MIG_MEM = 11;
constexpr int DRAM_PAGES = 64;

uint32_t rng_state = 12345;

uint32_t rnd() {
  uint32_t x = rng_state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  rng_state = x;
  return x;
}

int rnd_range(int lo, int hi) { return lo + static_cast<int>(rnd() % static_cast<uint32_t>(hi - lo + 1)); }

// sequences of a stored LZ4 block, the trailing literals included
int count_sequences(const uint8_t *stream, int size) {
  int in = 0;
  int count = 0;
  while (in < size) {
    int token = stream[in++];
    count++;
    int lits = token >> 4;
    if (lits == 15) {
      int b;
      do {
        b = stream[in++];
        lits += b;
      } while (b == 255 && in < size);
    }
    in += lits;
    if (in >= size) break;
    in += 2;
    if ((token & 15) == 15) {
      while (in < size && stream[in++] == 255) {
      }
    }
  }
  return count;
}

// block-format rules that liblz4's decoder does not enforce on its own
bool check_rules(const uint8_t *stream, int size) {
  int in = 0;
  int pos = 0;
  while (true) {
    if (in >= size) return false;
    int token = stream[in++];
    int lits = token >> 4;
    if (lits == 15) {
      int b;
      do {
        if (in >= size) return false;
        b = stream[in++];
        lits += b;
      } while (b == 255);
    }
    if (in + lits > size || pos + lits > BLOCK) return false;
    in += lits;
    pos += lits;
    if (in == size) return pos == BLOCK && lits >= 5;
    if (in + 2 > size) return false;
    int offset = stream[in] | (stream[in + 1] << 8);
    in += 2;
    int mlen = (token & 15) + 4;
    if ((token & 15) == 15) {
      int b;
      do {
        if (in >= size) return false;
        b = stream[in++];
        mlen += b;
      } while (b == 255);
    }
    if (offset == 0 || offset > pos) return false;
    if (pos > BLOCK - 12 || pos + mlen > BLOCK - 5) return false;
    pos += mlen;
  }
}

int reference_size(const uint8_t *block) {
  char out[LZ4_COMPRESSBOUND(BLOCK)];
  int size = LZ4_compress_default(reinterpret_cast<const char *>(block), out, BLOCK, sizeof(out));
  return size >= BLOCK ? BLOCK : size;
}

struct Page {
  std::string group;
  int tag = 0;
  int frame = 0;
  uint8_t data[PAGE];
  bool expect_raw = false;
  bool mem_err = false;
  uint64_t submitted = 0;
  uint64_t done_at = 0;
  bool done = false;
};

struct Request {
  uint64_t addr;
  int ctx;
  int beat;
  uint64_t ready;
};

struct Readout {
  int slot;
  int tag;
  int lines;
  int next;
  uint64_t start;
  uint32_t len[BLOCKS];
  bool zero;
  bool over;
  bool err;
  std::vector<uint8_t> bytes;
};

struct Corpus {
  long design = 0;
  long reference = 0;
};

// internal events the cases are meant to reach
struct Events {
  uint64_t stalls = 0;
  uint64_t positions = 0;
  uint64_t dropped = 0;
};

class Bench {
 public:
  // the clock starts low, so the first cycle has a rising edge that samples reset
  explicit Bench(VerilatedContext *context)
      : context_(context), top_(new Vbic_lz4_enc{context}), dram_(DRAM_PAGES * PAGE) {
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  void check(bool ok, const std::string &what) {
    if (ok) {
      passed_++;
    } else {
      failed_++;
      std::printf("FAIL %s\n", what.c_str());
    }
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    bool quiet = true;
    for (int i = 0; i < cycles; i++) {
      cycle();
      // a job offered during reset must not be taken
      top_->i_job_valid = 1;
      top_->eval();
      quiet = quiet && !top_->o_job_ready && !top_->o_rd_req_valid && !top_->o_done_valid;
    }
    check(quiet, "no transfer while in reset");
    top_->i_rst_n = 1;
    requests_.clear();
    reads_.clear();
    pending_.clear();
    inflight_.clear();
    job_valid_ = false;
    read_pending_ = false;
  }

  // queue one page for compression
  void submit(const std::string &group, const uint8_t *data, bool expect_raw, bool mem_err = false) {
    auto page = std::make_unique<Page>();
    page->group = group;
    page->tag = next_tag_++ & 0xff;
    page->frame = next_frame_;
    next_frame_ = (next_frame_ + 1) % DRAM_PAGES;
    std::memcpy(page->data, data, PAGE);
    std::memcpy(&dram_[static_cast<size_t>(page->frame) * PAGE], data, PAGE);
    page->expect_raw = expect_raw;
    page->mem_err = mem_err;
    if (mem_err) error_frames_.push_back(page->frame);
    pending_.push_back(std::move(page));
  }

  // run until every submitted page is reported and read out
  bool drain(uint64_t limit) {
    uint64_t start = cycles_;
    while (!pending_.empty() || !inflight_.empty() || !reads_.empty() || job_valid_) {
      cycle();
      if (cycles_ - start > limit) {
        check(false, "watchdog: pages still in flight");
        return false;
      }
    }
    for (int i = 0; i < 10; i++) cycle();
    check(top_->o_idle, "unit idle after the last page");
    return true;
  }

  void set_release_delay(int lo, int hi) {
    release_lo_ = lo;
    release_hi_ = hi;
  }
  void set_ready_percent(int percent) { ready_percent_ = percent; }
  void set_extra_delay(int extra) { extra_delay_ = extra; }

  uint64_t cycles() const { return cycles_; }
  const std::vector<uint64_t> &done_times() const { return done_times_; }
  void clear_done_times() { done_times_.clear(); }
  Corpus &corpus(int kind) { return corpora_[kind]; }
  long sequences(const std::string &group) { return sequences_[group]; }
  Events take_events() {
    Events e = events_;
    events_ = Events{};
    return e;
  }

  // run a few cycles with a page in flight, then reset
  void reset_in_flight(int after) {
    for (int i = 0; i < after; i++) cycle();
    pending_.clear();
    inflight_.clear();
    reset(3);
  }

  // inputs change before the falling edge, at which some RAM wrappers take them
  void cycle() {
    drive();
    top_->eval();
    top_->i_clk = 0;
    top_->eval();
    sample();
    top_->i_clk = 1;
    top_->eval();
    cycles_++;
    context_->timeInc(1);
  }

 private:
  void drive() {
    // job
    if (!job_valid_ && !pending_.empty() && top_->i_rst_n) {
      job_valid_ = true;
    }
    top_->i_job_valid = job_valid_;
    if (job_valid_) {
      Page *page = pending_.front().get();
      top_->i_job = (static_cast<uint64_t>(page->frame) * PAGE << 8) | static_cast<uint64_t>(page->tag);
    }
    cls_ = rnd() & 1;
    top_->i_cls = cls_;
    top_->i_rd_req_ready = top_->i_rst_n && (rnd_range(0, 99) < ready_percent_);

    // read data: one beat per cycle from any request whose latency has passed
    top_->i_rd_valid = 0;
    if (top_->i_rst_n) {
      std::vector<size_t> ready;
      for (size_t i = 0; i < requests_.size(); i++) {
        if (requests_[i].ready <= cycles_) ready.push_back(i);
      }
      if (!ready.empty() && rnd_range(0, 9) < 9) {
        Request &req = requests_[ready[rnd() % ready.size()]];
        uint64_t addr = req.addr + static_cast<uint64_t>(req.beat) * 64;
        for (int w = 0; w < 16; w++) {
          uint32_t word;
          std::memcpy(&word, &dram_[addr + 4 * w], 4);
          top_->i_rd_data[w] = word;
        }
        uint32_t last = req.beat == 15;
        uint32_t err = 0;
        for (int frame : error_frames_) {
          if (req.addr / PAGE == static_cast<uint64_t>(frame) && (req.addr / BLOCK) % BLOCKS == 2 && req.beat == 5) err = 1;
        }
        top_->i_rd_info =
            (SRC_ENC << 18) | (static_cast<uint32_t>(req.ctx) << 10) | (req.beat << 2) | (last << 1) | err;
        top_->i_rd_valid = 1;
        req.beat++;
        if (req.beat == 16) {
          for (size_t i = 0; i < requests_.size(); i++) {
            if (&requests_[i] == &req) {
              requests_.erase(requests_.begin() + static_cast<long>(i));
              break;
            }
          }
        }
      } else if (rnd_range(0, 3) == 0) {
        // a beat for another unit, with the same context value
        for (int w = 0; w < 16; w++) top_->i_rd_data[w] = rnd();
        top_->i_rd_info = (SRC_HOST << 18) | ((rnd() & 1) << 10) | ((rnd() & 15) << 2) | (1 << 1);
        top_->i_rd_valid = 1;
      }
    }

    // staged line reads, one line per cycle
    top_->i_stage_read = 0;
    top_->i_stage_release = 0;
    if (!reads_.empty() && top_->i_rst_n) {
      Readout &out = reads_.front();
      if (cycles_ >= out.start) {
        if (out.next < out.lines) {
          top_->i_stage_read = 1;
          top_->i_stage_read_slot = out.slot;
          top_->i_stage_read_line = out.next;
        } else if (out.next == out.lines + 1) {
          top_->i_stage_release = 1;
          top_->i_stage_release_slot = out.slot;
        }
      }
    }
  }

  void sample() {
    if (!top_->i_rst_n) return;
    uint64_t now = cycles_;

    auto *root = top_->rootp;
    if (root->bic_lz4_enc__DOT__advance) {
      events_.positions += static_cast<uint64_t>(__builtin_popcount(root->bic_lz4_enc__DOT__u_hash__DOT__eligible));
      events_.dropped += static_cast<uint64_t>(__builtin_popcount(root->bic_lz4_enc__DOT__u_hash__DOT__eligible &
                                                                  ~root->bic_lz4_enc__DOT__u_hash__DOT__winner));
    } else if (!top_->o_idle) {
      events_.stalls++;
    }

    if (top_->i_job_valid && top_->o_job_ready) {
      pending_.front()->submitted = now;
      inflight_.push_back(std::move(pending_.front()));
      pending_.pop_front();
      job_valid_ = false;
    }

    if (top_->o_rd_req_valid) {
      uint64_t req = top_->o_rd_req;
      int cls = static_cast<int>((req >> 8) & 1);
      if (cls != cls_) {
        check(false, "request class does not follow the class input");
      }
      if (top_->i_rd_req_ready) {
        Request r;
        r.addr = req >> 17;
        r.ctx = static_cast<int>(req & 0xff);
        r.beat = 0;
        r.ready = now + MEM_LATENCY + static_cast<uint64_t>(rnd_range(0, extra_delay_));
        int len = static_cast<int>((req >> 9) & 0xff);
        if (len != 15 || (r.addr & 1023) != 0 || r.addr >= dram_.size()) {
          check(false, "block request shape");
        }
        requests_.push_back(r);
      }
    }

    // read data of the line requested in the previous cycle
    if (read_pending_) {
      Readout &out = reads_.front();
      for (int w = 0; w < 16; w++) {
        uint32_t word = top_->o_stage_data[w];
        for (int b = 0; b < 4; b++) out.bytes.push_back(static_cast<uint8_t>(word >> (8 * b)));
      }
      read_pending_ = false;
    }
    if (top_->i_stage_read) {
      read_pending_ = true;
      reads_.front().next++;
    } else if (top_->i_stage_release) {
      finish(reads_.front());
      reads_.pop_front();
    } else if (!reads_.empty() && reads_.front().next == reads_.front().lines && !read_pending_ &&
               now >= reads_.front().start) {
      reads_.front().next++;
    }

    if (top_->o_err_valid) {
      uint64_t rec = top_->o_err;
      int cause = static_cast<int>(rec >> 54);
      int id = static_cast<int>(rec & 0xffff);
      err_reports_.push_back((cause << 16) | id);
    }

    if (top_->o_done_valid) {
      uint64_t done = top_->o_done;
      Readout out;
      out.err = done & 1;
      out.over = (done >> 1) & 1;
      out.zero = (done >> 2) & 1;
      for (int b = 0; b < BLOCKS; b++) out.len[b] = static_cast<uint32_t>((done >> (3 + 11 * b)) & 0x7ff);
      out.slot = static_cast<int>((done >> 47) & 1);
      out.tag = static_cast<int>((done >> 48) & 0xff);
      int total = 0;
      for (int b = 0; b < BLOCKS; b++) total += static_cast<int>(out.len[b]);
      int bytes = total > STAGE_BYTES ? STAGE_BYTES : total;
      out.lines = (bytes + 63) / 64;
      out.next = 0;
      out.start = now + 1 + static_cast<uint64_t>(rnd_range(release_lo_, release_hi_));
      reads_.push_back(out);
      done_times_.push_back(now);
    }
  }

  void finish(const Readout &out) {
    if (inflight_.empty()) {
      check(false, "page result without a job");
      return;
    }
    std::unique_ptr<Page> page = std::move(inflight_.front());
    inflight_.pop_front();
    std::string name = page->group + " tag " + std::to_string(page->tag);
    bool ok = true;
    auto expect = [&](bool condition, const char *what) {
      if (!condition) {
        std::printf("  %s: %s\n", name.c_str(), what);
        ok = false;
      }
    };

    expect(out.tag == page->tag, "tag out of order");
    bool zero = true;
    for (int i = 0; i < PAGE; i++) zero = zero && page->data[i] == 0;
    expect(out.zero == zero, "all-zero flag");
    expect(out.err == page->mem_err, "error flag");
    if (page->mem_err) {
      bool reported = false;
      for (int r : err_reports_) reported = reported || r == ((ERR_MIG_MEM << 16) | page->tag);
      expect(reported, "read error not reported");
      for (size_t i = 0; i < error_frames_.size(); i++) {
        if (error_frames_[i] == page->frame) {
          error_frames_.erase(error_frames_.begin() + static_cast<long>(i));
          break;
        }
      }
      check(ok, name);
      return;
    }
    int total = 0;
    for (int b = 0; b < BLOCKS; b++) {
      expect(out.len[b] >= 1 && out.len[b] <= BLOCK, "block length out of range");
      total += static_cast<int>(out.len[b]);
    }
    expect(out.over == (total > STAGE_BYTES), "over-3 KB flag");

    int start = 0;
    for (int b = 0; b < BLOCKS; b++) {
      const uint8_t *original = page->data + b * BLOCK;
      int len = static_cast<int>(out.len[b]);
      int reference = reference_size(original);
      if (page->expect_raw) {
        expect(len == BLOCK, "block liblz4 cannot compress is not stored raw");
      }
      if (start + len <= STAGE_BYTES && len >= 1 && len <= BLOCK) {
        const uint8_t *stored = out.bytes.data() + start;
        if (len == BLOCK) {
          expect(std::memcmp(stored, original, BLOCK) == 0, "raw block differs");
        } else {
          char decoded[BLOCK];
          int size = LZ4_decompress_safe(reinterpret_cast<const char *>(stored), decoded, len, BLOCK);
          expect(size == BLOCK, "LZ4 block does not decode to 1,024 bytes");
          expect(size == BLOCK && std::memcmp(decoded, original, BLOCK) == 0, "decoded block differs");
          expect(check_rules(stored, len), "end-of-block rules");
          sequences_[page->group] += count_sequences(stored, len);
        }
      }
      start += len;
      for (int kind = 0; kind < CORPUS_KINDS; kind++) {
        if (page->group == corpus_name(kind)) {
          corpora_[kind].design += len;
          corpora_[kind].reference += reference;
        }
      }
    }
    if (!ok) {
      std::printf("  lengths %u %u %u %u\n", out.len[0], out.len[1], out.len[2], out.len[3]);
    }
    check(ok, name);
  }

  VerilatedContext *context_;
  std::unique_ptr<Vbic_lz4_enc> top_;
  std::vector<uint8_t> dram_;
  std::deque<std::unique_ptr<Page>> pending_;
  std::deque<std::unique_ptr<Page>> inflight_;
  std::vector<Request> requests_;
  std::deque<Readout> reads_;
  std::vector<uint64_t> done_times_;
  std::vector<int> error_frames_;
  std::vector<int> err_reports_;
  Corpus corpora_[CORPUS_KINDS];
  std::map<std::string, long> sequences_;
  Events events_;
  bool job_valid_ = false;
  bool read_pending_ = false;
  int cls_ = 0;
  int next_tag_ = 1;
  int next_frame_ = 0;
  int release_lo_ = 0;
  int release_hi_ = 40;
  int ready_percent_ = 70;
  int extra_delay_ = 12;
  uint64_t cycles_ = 0;
  int passed_ = 0;
  int failed_ = 0;
};

void random_bytes(uint8_t *data, int size) {
  for (int i = 0; i < size; i++) data[i] = static_cast<uint8_t>(rnd());
}

// blocks aimed at the end-of-block limits and the length-field boundaries
void boundary_page(int variant, uint8_t *page) {
  for (int b = 0; b < BLOCKS; b++) {
    uint8_t *block = page + b * BLOCK;
    int v = variant * BLOCKS + b;
    random_bytes(block, BLOCK);
    switch (v % 8) {
      case 0: {
        // repeat of an earlier run that reaches the end of the block
        int from = 1000 + v % 24;
        std::memcpy(block + from, block + 100, static_cast<size_t>(BLOCK - from));
        break;
      }
      case 1: {
        // zeros from a position near the last allowed match start
        int from = 1004 + v % 14;
        std::memset(block + from, 0, static_cast<size_t>(BLOCK - from));
        break;
      }
      case 2: {
        // literal runs at the extension-byte boundaries, then a long match
        static const int lits[] = {14, 15, 16, 269, 270, 271, 524, 525, 779, 780};
        int run = lits[v % 10];
        std::memcpy(block + run, block, static_cast<size_t>(BLOCK - run));
        break;
      }
      case 3: {
        // match lengths at the extension-byte boundaries
        static const int lens[] = {18, 19, 20, 273, 274, 275, 528, 529, 783, 784};
        int len = lens[v % 10];
        std::memcpy(block + 200, block + 40, static_cast<size_t>(len));
        break;
      }
      case 4: {
        // short periods, offsets below the word width
        int period = 1 + v % 9;
        for (int i = 300; i < BLOCK; i++) block[i] = block[i - period];
        break;
      }
      case 5: {
        // a match ending exactly at the last allowed byte and one byte after it
        int end = 1018 + v % 3;
        std::memcpy(block + 900, block + 10, static_cast<size_t>(end - 900));
        break;
      }
      case 6: {
        // matches whose candidates sit at the start of the block
        std::memcpy(block + 8, block, 64);
        std::memcpy(block + 512, block, 400);
        break;
      }
      default: {
        // many short repeats one after another
        for (int i = 64; i + 12 < BLOCK; i += 12) std::memcpy(block + i, block + (i % 48), 5 + v % 4);
        break;
      }
    }
  }
}

// random blocks with a few short repeats, so the compressed form ends just past 1,024 bytes
// after some sequences were already staged
void near_raw_page(int variant, uint8_t *page) {
  random_bytes(page, PAGE);
  for (int b = 0; b < BLOCKS; b++) {
    uint8_t *block = page + b * BLOCK;
    int repeats = (variant + b) % 5;
    int len = 4 + (variant + b) % 4;
    for (int r = 0; r < repeats; r++) {
      int to = 100 + r * 200 + (variant * 7) % 50;
      std::memcpy(block + to, block + to - 37 - r, static_cast<size_t>(len));
    }
  }
}

// patterns that send most positions of a word to one bank
void conflict_page(int variant, uint8_t *page) {
  for (int i = 0; i < PAGE; i++) page[i] = 0;
  switch (variant % 4) {
    case 0:
      for (int i = 0; i < PAGE; i++) page[i] = static_cast<uint8_t>(i % 2 ? 0x5a : 0xa5);
      break;
    case 1:
      for (int i = 0; i < PAGE; i++) page[i] = static_cast<uint8_t>((i % 4) * 0x11 + 1);
      break;
    case 2: {
      uint8_t unit[8];
      random_bytes(unit, 8);
      for (int i = 0; i < PAGE; i++) page[i] = unit[i % 8];
      for (int i = 0; i < PAGE; i += 97) page[i] ^= 0xff;
      break;
    }
    default:
      for (int i = 0; i < PAGE; i++) page[i] = static_cast<uint8_t>((i / 3) % 5);
      break;
  }
}

// runs of five or six equal bytes, each a literal and an offset-1 match, so a sequence
// starts every 5 or 6 bytes
void dense_page(uint8_t *page) {
  int at = 0;
  while (at < PAGE) {
    int run = rnd_range(5, 6);
    uint8_t value = static_cast<uint8_t>(rnd());
    for (int i = 0; i < run && at < PAGE; i++) page[at++] = value;
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char *seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg[0] != '\0') {
    rng_state = static_cast<uint32_t>(std::strtoul(seed_arg + 6, nullptr, 0)) | 1u;
  }
  Bench bench(context.get());
  uint8_t page[PAGE];

  bench.reset(5);

  // every corpus
  for (int kind = 0; kind < CORPUS_KINDS; kind++) {
    for (unsigned seed = 1; seed <= 10; seed++) {
      corpus_page(kind, seed, page);
      bench.submit(corpus_name(kind), page, kind == CORPUS_RANDOM);
    }
  }
  bench.drain(200000);
  bench.take_events();

  // random data, all zero, and hand-made end-of-block cases
  for (int i = 0; i < 4; i++) {
    random_bytes(page, PAGE);
    bench.submit("random data", page, true);
  }
  std::memset(page, 0, PAGE);
  for (int i = 0; i < 3; i++) bench.submit("all zero", page, false);
  for (int at : {0, 63, 100, 1023, 2111, 3000, 4095}) {
    std::memset(page, 0, PAGE);
    page[at] = static_cast<uint8_t>(1 + rnd() % 255);
    bench.submit("one nonzero byte", page, false);
  }
  for (int variant = 0; variant < 20; variant++) {
    boundary_page(variant, page);
    bench.submit("end of block", page, false);
  }
  for (int variant = 0; variant < 12; variant++) {
    near_raw_page(variant, page);
    bench.submit("near raw", page, false);
  }
  bench.drain(200000);
  bench.take_events();
  for (int variant = 0; variant < 8; variant++) {
    conflict_page(variant, page);
    bench.submit("bank conflicts", page, false);
  }
  bench.drain(200000);
  {
    Events e = bench.take_events();
    double share = e.positions ? static_cast<double>(e.dropped) / static_cast<double>(e.positions) : 0.0;
    std::printf("MEASURE lz4_enc bank conflicts drop %.1f%% of positions on the conflict patterns\n", 100.0 * share);
    bench.check(share > 0.4, "conflict patterns drop more positions than random data");
  }

  // a read error in one block marks its page and is reported once
  for (int i = 0; i < 3; i++) {
    corpus_page(CORPUS_TEXT, 400 + i, page);
    bench.submit(i == 1 ? "read error" : "around read error", page, false, i == 1);
  }
  bench.drain(200000);

  // staging slots held long, so the scan pipeline stalls behind the emitter
  bench.set_release_delay(600, 1500);
  for (int i = 0; i < 8; i++) {
    corpus_page(i % CORPUS_KINDS, 100 + i, page);
    bench.submit("slow release", page, false);
  }
  bench.drain(200000);
  {
    Events e = bench.take_events();
    std::printf("MEASURE lz4_enc %llu stall cycles behind held staging slots\n", static_cast<unsigned long long>(e.stalls));
    bench.check(e.stalls > 100, "scan pipeline stalls behind held staging slots");
  }
  bench.set_release_delay(0, 40);

  // reset with a page in flight, then a job in the first cycle after reset
  for (int after : {3, 40, 300, 700}) {
    corpus_page(CORPUS_TEXT, 200 + after, page);
    bench.submit("before reset", page, false);
    bench.submit("before reset", page, false);
    bench.reset_in_flight(after);
    corpus_page(CORPUS_POINTER, 300 + after, page);
    bench.submit("after reset", page, false);
    bench.drain(20000);
  }

  // back-to-back pages for the input rate, per corpus and on dense short sequences
  bench.set_release_delay(0, 0);
  bench.set_ready_percent(80);
  bench.set_extra_delay(8);
  const int rate_pages = 12;
  auto measure_rate = [&](const std::string &name, const std::function<void(int, uint8_t *)> &make) {
    bench.clear_done_times();
    for (int i = 0; i < rate_pages; i++) {
      make(i, page);
      bench.submit("rate " + name, page, false);
    }
    bench.drain(400000);
    const std::vector<uint64_t> &times = bench.done_times();
    double rate = 0;
    if (times.size() == static_cast<size_t>(rate_pages)) {
      rate = static_cast<double>(PAGE) * (rate_pages - 1) / static_cast<double>(times.back() - times.front());
    }
    bool ok = rate >= 7.95;
    long sequences = bench.sequences("rate " + name);
    double spacing = sequences ? static_cast<double>(PAGE) * rate_pages / static_cast<double>(sequences) : 0.0;
    std::printf("MEASURE lz4_enc input rate %-28s %.3f bytes per cycle (target 8), %.1f bytes per sequence%s\n",
                name.c_str(), rate, spacing, ok ? "" : " MISS");
    bench.check(ok, "input rate " + name);
  };
  bench.take_events();
  for (int kind = 0; kind < CORPUS_KINDS; kind++) {
    measure_rate(corpus_name(kind), [kind](int i, uint8_t *data) { corpus_page(kind, 500 + i, data); });
  }
  {
    Events e = bench.take_events();
    double share = e.positions ? static_cast<double>(e.dropped) / static_cast<double>(e.positions) : 0.0;
    std::printf("MEASURE lz4_enc bank conflicts drop %.1f%% of positions on the corpora\n", 100.0 * share);
  }
  measure_rate("4-byte copies every 5 bytes", [](int, uint8_t *data) {
    random_bytes(data, PAGE);
    for (int at = 64; at + 8 <= PAGE; at += 5) std::memcpy(data + at, data + (at * 7) % 56, 4);
  });
  measure_rate("runs of 5 or 6 equal bytes", [](int, uint8_t *data) { dense_page(data); });

  // compressed size against liblz4 default, per corpus
  for (int kind = 0; kind < CORPUS_KINDS; kind++) {
    const Corpus &c = bench.corpus(kind);
    double ratio = c.reference ? static_cast<double>(c.design) / static_cast<double>(c.reference) : 0.0;
    bool ok = c.reference > 0 && ratio <= 1.15;
    std::printf("MEASURE lz4_enc size %-8s %7ld bytes, liblz4 %7ld, ratio %.3f (target 1.15)%s\n", corpus_name(kind),
                c.design, c.reference, ratio, ok ? "" : " MISS");
    bench.check(ok, std::string("size ratio ") + corpus_name(kind));
  }

  std::printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
