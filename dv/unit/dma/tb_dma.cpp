#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vsfec_dma_tb.h"
#include "../../coverage/sfec_coverage.h"
#include "verilated.h"

namespace {

// CONFIGURATION
constexpr int kReadClients = 5;
constexpr int kWriteClients = 6;
constexpr int kBeatWords = 16;
constexpr int kAddrBits = 34;
constexpr int kPageBeats = 64;
constexpr int kSlotFloor[kReadClients] = {2, 2, 2, 1, 1};
constexpr int kSlotCap[kReadClients] = {4, 20, 16, 12, 8};
constexpr int kMaxWrites = 32;
constexpr int kFloorWaitBound = 64;
constexpr int kWriteWaitBound = 4000;
constexpr int kMaxLowRun = 8;
constexpr int kHarqRead = 2;
constexpr int kHarqWrite = 1;
constexpr int kHarqWindowBeats = 512;
constexpr const char* kReadName[kReadClients] = {"host", "llr", "harq", "encode", "polar"};
constexpr const char* kWriteName[kWriteClients] = {"host", "harq", "payload",
                                                    "encode", "polar-dec", "polar-enc"};

using Beat = std::array<uint32_t, kBeatWords>;

// BIT ACCESS
void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        const uint32_t mask = 1u << (bit % 32);
        if ((value >> i) & 1) {
            words[bit / 32] |= mask;
        } else {
            words[bit / 32] &= ~mask;
        }
    }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
    uint64_t value = 0;
    for (int i = 0; i < width; ++i) {
        const int bit = lsb + i;
        value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
}

void put_beat(uint32_t* words, int index, const Beat& beat) {
    std::memcpy(words + index * kBeatWords, beat.data(), sizeof(Beat));
}

Beat get_beat(const uint32_t* words, int index) {
    Beat beat;
    std::memcpy(beat.data(), words + index * kBeatWords, sizeof(Beat));
    return beat;
}

uint64_t mix(uint64_t x) {
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

// Content of a beat never written: a fixed function of its address
Beat pattern_beat(uint64_t beat_addr) {
    Beat beat;
    for (int i = 0; i < kBeatWords; ++i) {
        beat[i] = static_cast<uint32_t>(mix(beat_addr * kBeatWords + i));
    }
    return beat;
}

const Beat kZeroBeat{};

// RANDOM SOURCE
class Random {
  public:
    explicit Random(uint64_t seed) : engine_(seed) {}
    bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(engine_) < p; }
    int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(engine_); }
    uint32_t word() { return static_cast<uint32_t>(engine_()); }
    Beat beat() {
        Beat beat;
        for (auto& w : beat) w = word();
        return beat;
    }

  private:
    std::mt19937_64 engine_;
};

// READY with random stalls of bounded length
struct Throttle {
    double p_high = 1.0;
    int low_run = 0;
    bool next(Random& rng) {
        if (low_run >= kMaxLowRun || rng.chance(p_high)) {
            low_run = 0;
            return true;
        }
        ++low_run;
        return false;
    }
};

struct Failure {
    std::string text;
};

[[noreturn]] void fail(uint64_t cycle, const char* format, ...) __attribute__((format(printf, 2, 3)));

void fail(uint64_t cycle, const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    throw Failure{"cycle " + std::to_string(cycle) + ": " + text};
}

// TRANSACTIONS
struct ReadRequest {
    uint64_t addr = 0;
    int len = 0;
};

struct ReadBurst {
    uint64_t addr = 0;
    int len = 0;
    std::vector<uint8_t> resp;
    std::vector<Beat> data;
    uint64_t ready_cycle = 0;
    int beat = 0;
};

struct WriteBurst {
    uint64_t addr = 0;
    int len = 0;
    int tag = 0;
    std::vector<Beat> data;
    std::vector<uint64_t> strb;
};

struct WriteBeat {
    Beat data;
    uint64_t strb = 0;
    bool last = false;
};

// A burst from its acceptance by the DMA until both its AW and its last W beat are in
struct AxiWrite {
    int id = 0;
    WriteBurst burst;
    int beat = 0;
    uint64_t order = 0;
    bool aw_done = false;
    bool w_done() const { return beat > burst.len; }
};

struct PendingB {
    uint64_t ready_cycle = 0;
    int resp = 0;
    int tag = 0;
    uint64_t order = 0;
};

struct ExpectedB {
    int tag = 0;
    bool error = false;
};

struct Range {
    uint64_t addr = 0;
    int len = 0;
    bool overlaps(uint64_t other_addr, int other_len) const {
        return addr <= other_addr + other_len && other_addr <= addr + len;
    }
};

bool overlaps_any(const std::deque<Range>& ranges, uint64_t addr, int len) {
    for (const Range& range : ranges) {
        if (range.overlaps(addr, len)) return true;
    }
    return false;
}

// TRAFFIC PROFILE
struct Profile {
    double read_rate[kReadClients];
    double read_ready[kReadClients];
    double write_rate[kWriteClients];
    double ar_ready = 1.0;
    double aw_ready = 1.0;
    double w_ready = 1.0;
    double r_gap = 0.0;
    int latency_min = 1;
    int latency_max = 300;
    int b_latency_max = 100;
    double read_error = 0.0;
    double write_error = 0.0;
    bool full_bursts = false;
    bool aw_waits_for_w = false;
};

class Bench {
  public:
    Bench(uint64_t seed, VerilatedContext* context, bool overlap_probe)
        : rng_(seed), context_(context), top_(new Vsfec_dma_tb{context}), overlap_probe_(overlap_probe) {}

    ~Bench() { top_->final(); }

    void run(int seed);

  private:
    // phases
    void reset(int cycles);
    void traffic(const Profile& profile, uint64_t cycles);
    void hog(uint64_t cycles);
    void aw_after_w(uint64_t cycles);
    void throughput();
    double rate(uint64_t& counter, uint64_t cycles);
    void drain();
    Profile random_profile();

    // one clock
    void cycle();
    void drive();
    void sample();
    void clear_state();
    bool idle() const;
    AxiWrite* next_aw();
    AxiWrite* next_w();

    // helpers
    ReadRequest random_read(int client);
    WriteBurst random_write(int client);
    uint64_t region(int base, int client) const {
        return (static_cast<uint64_t>(base + client) << 24) + (static_cast<uint64_t>(seed_) << 30);
    }

    Random rng_;
    VerilatedContext* context_;
    std::unique_ptr<Vsfec_dma_tb> top_;
    Profile profile_{};
    int seed_ = 0;
    uint64_t now_ = 0;
    bool rst_n_ = false;
    bool issue_ = true;
    bool overlap_probe_ = false;
    bool first_after_reset_ = false;
    int reset_cycle_ = 0;

    // HARQ reads and writes share a window and keep off each other's open bursts
    std::deque<Range> harq_reads_open_;
    std::deque<Range> harq_writes_open_;
    std::unordered_map<uint64_t, Beat> memory_;

    // read clients
    bool req_pending_[kReadClients] = {};
    ReadRequest req_[kReadClients];
    bool rsp_ready_[kReadClients] = {};
    bool hold_ready_low_[kReadClients] = {};
    std::deque<ReadRequest> ar_expect_[kReadClients];
    std::deque<ReadBurst> rsp_expect_[kReadClients];
    int held_[kReadClients] = {};
    int floor_wait_[kReadClients] = {};
    int request_wait_[kReadClients] = {};
    uint64_t accepted_[kReadClients] = {};
    int longest_wait_[kReadClients] = {};

    // write clients
    bool aw_pending_[kWriteClients] = {};
    WriteBurst aw_[kWriteClients];
    std::deque<WriteBeat> w_queue_[kWriteClients];
    std::deque<ExpectedB> b_expect_[kWriteClients];
    int writes_open_[kWriteClients] = {};
    int aw_wait_cycles_[kWriteClients] = {};

    // memory model
    Throttle ar_throttle_, aw_throttle_, w_throttle_;
    bool arready_ = false, awready_ = false, wready_ = false;
    std::deque<ReadBurst> reads_[kReadClients];
    bool r_present_ = false;
    int r_id_ = 0;
    std::deque<AxiWrite> writes_;
    std::deque<PendingB> b_pending_[kWriteClients];
    bool b_present_ = false;
    int b_id_ = 0;

    // statistics
    uint64_t read_bursts_ = 0, read_beats_ = 0, read_error_beats_ = 0;
    uint64_t write_bursts_ = 0, write_error_bursts_ = 0;
    uint64_t interleaves_ = 0, b_reorders_ = 0, w_ahead_beats_ = 0;
    int last_r_id_ = -1;
    uint64_t aw_count_ = 0;
    std::set<uint64_t> writes_unanswered_;
    int max_floor_wait_[kReadClients] = {};
    int max_held_[kReadClients] = {};
    int max_aw_wait_ = 0;
    uint64_t r_beats_ = 0, w_beats_ = 0, client_beats_ = 0;
    uint64_t floor_checks_ = 0;
};

// CLOCK
void Bench::cycle() {
    drive();
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    sample();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    if (context_->gotFinish() || context_->gotError()) fail(now_, "simulation stopped by an assertion");
    ++now_;
}

void Bench::drive() {
    top_->rst_n = rst_n_;

    // read clients
    uint32_t* req_addr = &top_->rd_req_addr[0];
    uint32_t req_len = 0;
    uint8_t req_valid = 0, rsp_ready = 0;
    for (int c = 0; c < kReadClients; ++c) {
        if (!req_pending_[c] && issue_ && rng_.chance(profile_.read_rate[c])) {
            const ReadRequest request = random_read(c);
            if (c != kHarqRead || overlap_probe_ || !overlaps_any(harq_writes_open_, request.addr, request.len)) {
                req_[c] = request;
                req_pending_[c] = true;
                if (c == kHarqRead) harq_reads_open_.push_back(Range{request.addr, request.len});
            }
        }
        if (req_pending_[c]) req_valid |= 1u << c;
        put_bits(req_addr, c * kAddrBits, kAddrBits, req_[c].addr);
        req_len |= static_cast<uint32_t>(req_[c].len) << (4 * c);
        rsp_ready_[c] = !hold_ready_low_[c] && rng_.chance(profile_.read_ready[c]);
        if (rsp_ready_[c]) rsp_ready |= 1u << c;
    }
    top_->rd_req_valid = req_valid;
    top_->rd_req_len = req_len;
    top_->rd_rsp_ready = rsp_ready;

    // write clients
    uint32_t* aw_addr = &top_->wr_aw_addr[0];
    uint32_t* w_data = &top_->wr_w_data[0];
    uint32_t* w_strb = &top_->wr_w_strb[0];
    uint32_t aw_len = 0;
    uint64_t aw_tag = 0;
    uint8_t aw_valid = 0, w_valid = 0, w_last = 0;
    for (int c = 0; c < kWriteClients; ++c) {
        if (!aw_pending_[c] && issue_ && writes_open_[c] < 40 && rng_.chance(profile_.write_rate[c])) {
            WriteBurst burst = random_write(c);
            if (c != kHarqWrite || !overlaps_any(harq_reads_open_, burst.addr, burst.len)) {
                aw_[c] = std::move(burst);
                aw_pending_[c] = true;
                if (c == kHarqWrite) harq_writes_open_.push_back(Range{aw_[c].addr, aw_[c].len});
            }
        }
        if (aw_pending_[c]) aw_valid |= 1u << c;
        put_bits(aw_addr, c * kAddrBits, kAddrBits, aw_[c].addr);
        aw_len |= static_cast<uint32_t>(aw_[c].len) << (4 * c);
        aw_tag |= static_cast<uint64_t>(aw_[c].tag) << (8 * c);
        if (!w_queue_[c].empty()) {
            const WriteBeat& beat = w_queue_[c].front();
            w_valid |= 1u << c;
            if (beat.last) w_last |= 1u << c;
            put_beat(w_data, c, beat.data);
            put_bits(w_strb, c * 64, 64, beat.strb);
        } else {
            put_beat(w_data, c, kZeroBeat);
        }
    }
    top_->wr_aw_valid = aw_valid;
    top_->wr_aw_len = aw_len;
    top_->wr_aw_tag = aw_tag;
    top_->wr_w_valid = w_valid;
    top_->wr_w_last = w_last;

    // memory model
    ar_throttle_.p_high = profile_.ar_ready;
    aw_throttle_.p_high = profile_.aw_ready;
    w_throttle_.p_high = profile_.w_ready;
    arready_ = rst_n_ && ar_throttle_.next(rng_);
    awready_ = rst_n_ && aw_throttle_.next(rng_);
    wready_ = rst_n_ && w_throttle_.next(rng_);
    // AWREADY only beside WVALID. The last beat of a burst is then taken only with or after
    // its AW, because an AW left without any W to come could never be accepted.
    if (profile_.aw_waits_for_w) {
        awready_ = awready_ && top_->m_axi_wvalid;
        const AxiWrite* w_write = next_w();
        const bool aw_now = awready_ && top_->m_axi_awvalid && next_aw() == w_write;
        if (top_->m_axi_wlast && w_write != nullptr && !w_write->aw_done && !aw_now) wready_ = false;
    }
    top_->m_axi_arready = arready_;
    top_->m_axi_awready = awready_;
    top_->m_axi_wready = wready_;

    // R: pick a ready burst of a random ID, one beat at a time
    if (!r_present_ && rst_n_ && !rng_.chance(profile_.r_gap)) {
        int ready_ids[kReadClients];
        int count = 0;
        for (int id = 0; id < kReadClients; ++id) {
            if (!reads_[id].empty() && reads_[id].front().ready_cycle <= now_) ready_ids[count++] = id;
        }
        if (count > 0) {
            r_present_ = true;
            r_id_ = ready_ids[rng_.range(0, count - 1)];
        }
    }
    top_->m_axi_rvalid = r_present_;
    if (r_present_) {
        const ReadBurst& burst = reads_[r_id_].front();
        const uint8_t resp = burst.resp[burst.beat];
        top_->m_axi_rid = r_id_;
        top_->m_axi_rresp = resp;
        top_->m_axi_rlast = burst.beat == burst.len;
        const Beat data = resp >= 2 ? Beat{0xDEADBEEFu} : burst.data[burst.beat];
        put_beat(&top_->m_axi_rdata[0], 0, data);
    }

    // B: pick a ready response of a random ID
    if (!b_present_ && rst_n_) {
        int ready_ids[kWriteClients];
        int count = 0;
        for (int id = 0; id < kWriteClients; ++id) {
            if (!b_pending_[id].empty() && b_pending_[id].front().ready_cycle <= now_) ready_ids[count++] = id;
        }
        if (count > 0) {
            b_present_ = true;
            b_id_ = ready_ids[rng_.range(0, count - 1)];
        }
    }
    top_->m_axi_bvalid = b_present_;
    if (b_present_) {
        top_->m_axi_bid = b_id_;
        top_->m_axi_bresp = b_pending_[b_id_].front().resp;
    }
}

void Bench::sample() {
    // RESET AND READY RULES
    // The memory port is quiet in every reset cycle. The client side is not gated, so its
    // valids are checked from the second reset cycle, and what it takes in reset is lost.
    if (!rst_n_) {
        if (top_->m_axi_arvalid || top_->m_axi_awvalid || top_->m_axi_wvalid) {
            fail(now_, "a memory transfer is offered during reset");
        }
        if (reset_cycle_ > 0 && (top_->rd_rsp_valid || top_->wr_b_valid)) {
            fail(now_, "a client response is offered after the first reset cycle");
        }
        ++reset_cycle_;
        return;
    }
    if (first_after_reset_ && (!(top_->rd_req_ready & 1) || !(top_->wr_aw_ready & 1))) {
        fail(now_, "host requests not taken in the first cycle after reset");
    }
    first_after_reset_ = false;
    if ((!top_->m_axi_rready || !top_->m_axi_bready)) fail(now_, "RREADY or BREADY low");

    // AR
    if (top_->m_axi_arvalid && arready_) {
        const int id = top_->m_axi_arid;
        const uint64_t addr = top_->m_axi_araddr;
        const int len = top_->m_axi_arlen;
        if (id >= kReadClients || ar_expect_[id].empty()) fail(now_, "AR with unexpected ID %d", id);
        const ReadRequest expected = ar_expect_[id].front();
        ar_expect_[id].pop_front();
        if (addr != expected.addr << 6 || len != expected.len) {
            fail(now_, "AR of %s is 0x%" PRIx64 "/%d, expected 0x%" PRIx64 "/%d", kReadName[id], addr, len,
                 expected.addr << 6, expected.len);
        }
        if (top_->m_axi_arsize != 6 || top_->m_axi_arburst != 1) fail(now_, "AR size or burst wrong");
        ReadBurst burst;
        burst.addr = expected.addr;
        burst.len = len;
        burst.ready_cycle = now_ + rng_.range(profile_.latency_min, profile_.latency_max);
        const bool errored = rng_.chance(profile_.read_error);
        const int pattern = rng_.range(0, 2);
        for (int beat = 0; beat <= len; ++beat) {
            uint8_t resp = 0;
            if (errored && (pattern == 0 || (pattern == 1 && beat == len) || rng_.chance(0.5))) {
                resp = rng_.chance(0.5) ? 2 : 3;
            }
            burst.resp.push_back(resp);
            const auto stored = memory_.find(expected.addr + beat);
            burst.data.push_back(stored != memory_.end() ? stored->second : pattern_beat(expected.addr + beat));
        }
        reads_[id].push_back(burst);
        rsp_expect_[id].push_back(burst);
        ++read_bursts_;
    }

    // R
    if (r_present_ && top_->m_axi_rready) {
        ReadBurst& burst = reads_[r_id_].front();
        if (last_r_id_ >= 0 && last_r_id_ != r_id_ && burst.beat != 0) ++interleaves_;
        last_r_id_ = r_id_;
        if (++burst.beat > burst.len) reads_[r_id_].pop_front();
        r_present_ = false;
        ++r_beats_;
    }

    // AW, in the order the DMA accepted the bursts
    if (top_->m_axi_awvalid && awready_) {
        const int id = top_->m_axi_awid;
        AxiWrite* write = next_aw();
        if (write == nullptr) fail(now_, "AW with ID %d and no burst accepted", id);
        if (id != write->id) fail(now_, "AW with ID %d ahead of the %s burst", id, kWriteName[write->id]);
        if (top_->m_axi_awaddr != write->burst.addr << 6 || top_->m_axi_awlen != write->burst.len) {
            fail(now_, "AW of %s does not match its request", kWriteName[id]);
        }
        if (top_->m_axi_awsize != 6 || top_->m_axi_awburst != 1) fail(now_, "AW size or burst wrong");
        write->aw_done = true;
        write->order = aw_count_;
        writes_unanswered_.insert(aw_count_++);
    }

    // W, in the same order and free to lead its AW
    if (top_->m_axi_wvalid && wready_) {
        AxiWrite* write = next_w();
        if (write == nullptr) fail(now_, "W beat with no burst accepted");
        const Beat data = get_beat(&top_->m_axi_wdata[0], 0);
        const bool last = top_->m_axi_wlast;
        if (data != write->burst.data[write->beat] || top_->m_axi_wstrb != write->burst.strb[write->beat]) {
            fail(now_, "W beat %d of %s carries the wrong data", write->beat, kWriteName[write->id]);
        }
        if (last != (write->beat == write->burst.len)) fail(now_, "WLAST wrong on %s", kWriteName[write->id]);
        const uint64_t beat_addr = write->burst.addr + write->beat;
        const auto stored = memory_.find(beat_addr);
        Beat merged = stored != memory_.end() ? stored->second : pattern_beat(beat_addr);
        const uint64_t strb = write->burst.strb[write->beat];
        for (int byte = 0; byte < 64; ++byte) {
            if ((strb >> byte) & 1) {
                const uint32_t mask = 0xFFu << (8 * (byte % 4));
                merged[byte / 4] = (merged[byte / 4] & ~mask) | (data[byte / 4] & mask);
            }
        }
        memory_[beat_addr] = merged;
        ++w_beats_;
        if (!write->aw_done) ++w_ahead_beats_;
        ++write->beat;
    }

    // A response is due once both the AW and the last W beat are in
    while (!writes_.empty() && writes_.front().aw_done && writes_.front().w_done()) {
        const AxiWrite& write = writes_.front();
        PendingB response;
        response.ready_cycle = now_ + rng_.range(1, profile_.b_latency_max);
        response.resp = rng_.chance(profile_.write_error) ? rng_.range(2, 3) : 0;
        response.tag = write.burst.tag;
        response.order = write.order;
        b_pending_[write.id].push_back(response);
        writes_.pop_front();
    }

    // B
    if (b_present_ && top_->m_axi_bready) {
        const PendingB response = b_pending_[b_id_].front();
        b_pending_[b_id_].pop_front();
        b_expect_[b_id_].push_back(ExpectedB{response.tag, response.resp >= 2});
        if (*writes_unanswered_.begin() != response.order) ++b_reorders_;
        writes_unanswered_.erase(response.order);
        b_present_ = false;
        ++write_bursts_;
        if (response.resp >= 2) ++write_error_bursts_;
    }

    // READ CLIENTS
    const uint32_t* rsp_data = &top_->rd_rsp_data[0];
    for (int c = 0; c < kReadClients; ++c) {
        const bool req_fire = req_pending_[c] && ((top_->rd_req_ready >> c) & 1);
        if ((top_->rd_req_ready >> c) & 1 && !req_pending_[c]) fail(now_, "req_ready without a request");
        if (req_pending_[c] && !req_fire && held_[c] < kSlotFloor[c]) {
            if (++floor_wait_[c] > kFloorWaitBound) {
                fail(now_, "%s holds %d slots, below its floor, and waited %d cycles", kReadName[c], held_[c],
                     floor_wait_[c]);
            }
            if (floor_wait_[c] > max_floor_wait_[c]) max_floor_wait_[c] = floor_wait_[c];
            ++floor_checks_;
        } else {
            floor_wait_[c] = 0;
        }
        if (req_pending_[c] && !req_fire) {
            longest_wait_[c] = std::max(longest_wait_[c], ++request_wait_[c]);
        } else {
            request_wait_[c] = 0;
        }
        if (req_fire) {
            ++accepted_[c];
            ar_expect_[c].push_back(req_[c]);
            req_pending_[c] = false;
            ++held_[c];
            if (held_[c] > max_held_[c]) max_held_[c] = held_[c];
            if (held_[c] > kSlotCap[c] + 2) fail(now_, "%s holds %d bursts, over its cap", kReadName[c], held_[c]);
        }

        if (!((top_->rd_rsp_valid >> c) & 1) || !rsp_ready_[c]) continue;
        if (rsp_expect_[c].empty()) fail(now_, "response to %s without a burst on AXI", kReadName[c]);
        ReadBurst& burst = rsp_expect_[c].front();
        const bool error = (top_->rd_rsp_error >> c) & 1;
        const bool last = (top_->rd_rsp_last >> c) & 1;
        const bool expected_error = burst.resp[burst.beat] >= 2;
        const Beat expected = expected_error ? kZeroBeat : burst.data[burst.beat];
        if (error != expected_error) fail(now_, "%s beat %d error flag %d, expected %d", kReadName[c], burst.beat,
                                          error, expected_error);
        if (get_beat(rsp_data, c) != expected) {
            fail(now_, "%s beat %d of 0x%" PRIx64 " carries the wrong data", kReadName[c], burst.beat, burst.addr);
        }
        if (last != (burst.beat == burst.len)) fail(now_, "%s last flag wrong", kReadName[c]);
        ++read_beats_;
        ++client_beats_;
        if (error) ++read_error_beats_;
        if (++burst.beat > burst.len) {
            rsp_expect_[c].pop_front();
            --held_[c];
            if (c == kHarqRead) harq_reads_open_.pop_front();
        }
    }

    // WRITE CLIENTS
    for (int c = 0; c < kWriteClients; ++c) {
        if (aw_pending_[c] && !((top_->wr_aw_ready >> c) & 1)) {
            if (++aw_wait_cycles_[c] > kWriteWaitBound) fail(now_, "%s write burst never accepted", kWriteName[c]);
            if (aw_wait_cycles_[c] > max_aw_wait_) max_aw_wait_ = aw_wait_cycles_[c];
        } else {
            aw_wait_cycles_[c] = 0;
        }
        if (aw_pending_[c] && ((top_->wr_aw_ready >> c) & 1)) {
            const WriteBurst& burst = aw_[c];
            for (int beat = 0; beat <= burst.len; ++beat) {
                w_queue_[c].push_back(WriteBeat{burst.data[beat], burst.strb[beat], beat == burst.len});
            }
            AxiWrite write;
            write.id = c;
            write.burst = burst;
            writes_.push_back(std::move(write));
            aw_pending_[c] = false;
            ++writes_open_[c];
        } else if ((top_->wr_aw_ready >> c) & 1) {
            fail(now_, "aw_ready without a burst");
        }
        if ((top_->wr_w_ready >> c) & 1) {
            if (w_queue_[c].empty()) fail(now_, "w_ready to %s with no beat left", kWriteName[c]);
            w_queue_[c].pop_front();
        }
        if ((top_->wr_b_valid >> c) & 1) {
            if (b_expect_[c].empty()) fail(now_, "b_valid to %s before its B response", kWriteName[c]);
            const ExpectedB expected = b_expect_[c].front();
            b_expect_[c].pop_front();
            const int tag = static_cast<int>((top_->wr_b_tag >> (8 * c)) & 0xFF);
            const bool error = (top_->wr_b_error >> c) & 1;
            if (tag != expected.tag || error != expected.error) {
                fail(now_, "b_valid to %s with tag %d error %d, expected %d %d", kWriteName[c], tag, error,
                     expected.tag, expected.error);
            }
            --writes_open_[c];
            if (c == kHarqWrite) harq_writes_open_.pop_front();
        }
    }
}

// REQUEST GENERATION
ReadRequest Bench::random_read(int client) {
    ReadRequest request;
    const uint64_t beat = static_cast<uint64_t>(rng_.range(0, (1 << 16) - 1));
    request.addr = (region(0, client) >> 6) + beat;
    if (client == kHarqRead) request.addr = (region(32, 0) >> 6) + beat % kHarqWindowBeats;
    if (profile_.full_bursts) {
        request.addr &= ~uint64_t{15};
        request.len = 15;
        return request;
    }
    const int room = kPageBeats - 1 - static_cast<int>(request.addr % kPageBeats);
    request.len = std::min(rng_.chance(0.5) ? 15 : rng_.range(0, 15), room);
    return request;
}

WriteBurst Bench::random_write(int client) {
    WriteBurst burst;
    const uint64_t beat = static_cast<uint64_t>(rng_.range(0, (1 << 16) - 1));
    burst.addr = (region(16, client) >> 6) + beat;
    if (client == kHarqWrite) burst.addr = (region(32, 0) >> 6) + beat % kHarqWindowBeats;
    const int room = kPageBeats - 1 - static_cast<int>(burst.addr % kPageBeats);
    burst.len = std::min(rng_.chance(0.5) ? 15 : rng_.range(0, 15), room);
    if (profile_.full_bursts) {
        burst.addr &= ~uint64_t{15};
        burst.len = 15;
    }
    burst.tag = rng_.range(0, 255);
    for (int i = 0; i <= burst.len; ++i) {
        burst.data.push_back(rng_.beat());
        burst.strb.push_back(rng_.chance(0.8) ? ~0ull : (static_cast<uint64_t>(rng_.word()) << 32 | rng_.word()));
    }
    return burst;
}

Profile Bench::random_profile() {
    static const double kReady[] = {1.0, 0.9, 0.5, 0.2, 0.05};
    static const double kRate[] = {0.0, 0.02, 0.1, 0.3, 1.0};
    Profile profile;
    for (int c = 0; c < kReadClients; ++c) {
        profile.read_rate[c] = kRate[rng_.range(0, 4)];
        profile.read_ready[c] = kReady[rng_.range(0, 4)];
    }
    for (int c = 0; c < kWriteClients; ++c) profile.write_rate[c] = kRate[rng_.range(0, 4)];
    profile.ar_ready = rng_.chance(0.5) ? 1.0 : 0.1 * rng_.range(1, 9);
    profile.aw_ready = rng_.chance(0.5) ? 1.0 : 0.1 * rng_.range(1, 9);
    profile.w_ready = rng_.chance(0.5) ? 1.0 : 0.1 * rng_.range(1, 9);
    profile.r_gap = rng_.chance(0.5) ? 0.0 : 0.1 * rng_.range(1, 6);
    profile.latency_min = rng_.range(1, 50);
    profile.latency_max = profile.latency_min + rng_.range(0, 300);
    profile.b_latency_max = rng_.range(1, 150);
    profile.read_error = rng_.chance(0.5) ? 0.0 : 0.05;
    profile.write_error = rng_.chance(0.5) ? 0.0 : 0.05;
    profile.aw_waits_for_w = rng_.chance(0.25);
    switch (rng_.range(0, 5)) {
        case 0:
            // every reader at once
            for (double& rate : profile.read_rate) rate = 1.0;
            break;
        case 1:
            // AW held off while W is free, with the W stream mostly idle
            profile.aw_ready = 0.1 * rng_.range(1, 3);
            profile.w_ready = 1.0;
            for (double& rate : profile.write_rate) rate = 0.003 * rng_.range(1, 3);
            break;
        case 2:
            // one or two writes per client in flight, answered quickly
            profile.aw_ready = profile.w_ready = 1.0;
            profile.b_latency_max = rng_.range(1, 10);
            for (double& rate : profile.write_rate) rate = 0.05 * rng_.range(1, 4);
            break;
        default:
            break;
    }
    return profile;
}

// PHASES
void Bench::clear_state() {
    for (int c = 0; c < kReadClients; ++c) {
        req_pending_[c] = false;
        ar_expect_[c].clear();
        rsp_expect_[c].clear();
        reads_[c].clear();
        held_[c] = 0;
        floor_wait_[c] = 0;
        request_wait_[c] = 0;
    }
    for (int c = 0; c < kWriteClients; ++c) {
        aw_pending_[c] = false;
        w_queue_[c].clear();
        b_expect_[c].clear();
        b_pending_[c].clear();
        writes_open_[c] = 0;
        aw_wait_cycles_[c] = 0;
    }
    writes_.clear();
    writes_unanswered_.clear();
    harq_reads_open_.clear();
    harq_writes_open_.clear();
    r_present_ = false;
    b_present_ = false;
}

// Clients keep presenting requests during reset. The host's read and write, presented
// before reset ends, must be taken in the first cycle after it.
void Bench::reset(int cycles) {
    clear_state();
    rst_n_ = false;
    reset_cycle_ = 0;
    for (int i = 0; i < cycles; ++i) cycle();
    if (!req_pending_[0]) {
        req_[0] = random_read(0);
        req_pending_[0] = true;
    }
    if (!aw_pending_[0]) {
        aw_[0] = random_write(0);
        aw_pending_[0] = true;
    }
    rst_n_ = true;
    first_after_reset_ = true;
}

void Bench::traffic(const Profile& profile, uint64_t cycles) {
    profile_ = profile;
    for (uint64_t i = 0; i < cycles; ++i) cycle();
}

// LLR and encode reads fill their caps and never drain while the others keep asking.
void Bench::hog(uint64_t cycles) {
    Profile profile{};
    for (int c = 0; c < kReadClients; ++c) {
        profile.read_rate[c] = 0.05;
        profile.read_ready[c] = 1.0;
    }
    profile.read_rate[1] = profile.read_rate[3] = 1.0;
    for (int c = 0; c < kWriteClients; ++c) profile.write_rate[c] = 0.02;
    profile.ar_ready = 0.7;
    profile.aw_ready = profile.w_ready = 0.8;
    profile.latency_min = 20;
    profile.latency_max = 250;
    profile.b_latency_max = 50;
    profile.read_error = 0.02;
    hold_ready_low_[1] = hold_ready_low_[3] = true;
    uint64_t accepted[kReadClients];
    for (int c = 0; c < kReadClients; ++c) {
        accepted[c] = accepted_[c];
        longest_wait_[c] = 0;
    }
    traffic(profile, cycles);
    if (held_[1] + held_[3] < 25) fail(now_, "hogging clients hold only %d bursts", held_[1] + held_[3]);
    std::printf("seed %d: while llr and encode hold %d bursts:", seed_, held_[1] + held_[3]);
    for (int c : {0, 2, 4}) {
        const uint64_t count = accepted_[c] - accepted[c];
        std::printf(" %s %" PRIu64 " bursts, longest wait %d;", kReadName[c], count, longest_wait_[c]);
        if (count < 30) fail(now_, "%s got only %" PRIu64 " bursts while others hogged", kReadName[c], count);
    }
    std::printf("\n");
    hold_ready_low_[1] = hold_ready_low_[3] = false;
}

// The memory holds AWREADY until it sees WVALID, and every client's writes must still
// complete. Writes are sparse and AWREADY is often low, so most bursts start on an idle
// W channel and send beats ahead of their AW.
void Bench::aw_after_w(uint64_t cycles) {
    Profile profile{};
    for (int c = 0; c < kReadClients; ++c) {
        profile.read_rate[c] = 0.02;
        profile.read_ready[c] = 1.0;
    }
    for (int c = 0; c < kWriteClients; ++c) profile.write_rate[c] = 0.004;
    profile.aw_waits_for_w = true;
    profile.ar_ready = 1.0;
    profile.aw_ready = 0.3;
    profile.w_ready = 0.8;
    profile.latency_min = 20;
    profile.latency_max = 100;
    profile.b_latency_max = 30;
    const uint64_t bursts = write_bursts_;
    const uint64_t ahead = w_ahead_beats_;
    traffic(profile, cycles);
    drain();
    std::printf("seed %d: AWREADY only with WVALID: %" PRIu64 " write bursts, %" PRIu64 " W beats ahead of their AW\n",
                seed_, write_bursts_ - bursts, w_ahead_beats_ - ahead);
    if (write_bursts_ - bursts < 100) fail(now_, "only %" PRIu64 " writes completed", write_bursts_ - bursts);
    if (w_ahead_beats_ == ahead) fail(now_, "no W beat went ahead of its AW");
}

// Beats per cycle of a counter over a window, after the traffic has settled
double Bench::rate(uint64_t& counter, uint64_t cycles) {
    for (int i = 0; i < 1000; ++i) cycle();
    const uint64_t start = counter;
    for (uint64_t i = 0; i < cycles; ++i) cycle();
    return static_cast<double>(counter - start) / static_cast<double>(cycles);
}

// Full bursts at 200 cycles of read latency must keep R and W busy, and one client
// alone must be served at the full rate.
void Bench::throughput() {
    Profile profile{};
    profile.full_bursts = true;
    profile.latency_min = profile.latency_max = 200;
    profile.b_latency_max = 20;
    for (int c = 0; c < kReadClients; ++c) {
        profile.read_rate[c] = 1.0;
        profile.read_ready[c] = 1.0;
    }
    profile_ = profile;
    const double all_reads = rate(r_beats_, 4000);

    for (int c = 0; c < kReadClients; ++c) profile_.read_rate[c] = c == 1 ? 1.0 : 0.0;
    const double one_client = rate(client_beats_, 4000);

    for (int c = 0; c < kReadClients; ++c) profile_.read_rate[c] = 0.0;
    for (int c = 0; c < kWriteClients; ++c) profile_.write_rate[c] = 1.0;
    const double writes = rate(w_beats_, 4000);

    std::printf("seed %d: R beats a cycle %.3f (all clients), %.3f (llr alone); W beats a cycle %.3f\n", seed_,
                all_reads, one_client, writes);
    if (all_reads < 0.95 || one_client < 0.95 || writes < 0.95) fail(now_, "throughput below 0.95 beats a cycle");
    drain();
}

bool Bench::idle() const {
    for (int c = 0; c < kReadClients; ++c) {
        if (req_pending_[c] || !ar_expect_[c].empty() || !rsp_expect_[c].empty() || held_[c] != 0) return false;
    }
    for (int c = 0; c < kWriteClients; ++c) {
        if (aw_pending_[c] || !w_queue_[c].empty() || !b_expect_[c].empty() || writes_open_[c] != 0) {
            return false;
        }
    }
    return writes_.empty();
}

AxiWrite* Bench::next_aw() {
    for (AxiWrite& write : writes_) {
        if (!write.aw_done) return &write;
    }
    return nullptr;
}

AxiWrite* Bench::next_w() {
    for (AxiWrite& write : writes_) {
        if (!write.w_done()) return &write;
    }
    return nullptr;
}

// Every request made must be answered completely.
void Bench::drain() {
    issue_ = false;
    Profile profile = profile_;
    for (double& ready : profile.read_ready) ready = 1.0;
    profile_ = profile;
    for (int i = 0; i < 20000 && !idle(); ++i) cycle();
    if (!idle()) fail(now_, "traffic did not drain");
    for (int i = 0; i < 50; ++i) cycle();
    if (top_->rd_rsp_valid || top_->wr_b_valid || top_->m_axi_arvalid || top_->m_axi_awvalid ||
        top_->m_axi_wvalid) {
        fail(now_, "DMA still active after drain");
    }
    issue_ = true;
}

void Bench::run(int seed) {
    seed_ = seed;
    reset(5);
    aw_after_w(6000);
    for (int round = 0; round < 24; ++round) {
        traffic(random_profile(), 15000);
        if (round % 8 == 4) hog(6000);
        if (round == 13) {
            // Reset in mid-traffic, then continue from a clean memory model
            reset(rng_.range(1, 4));
        }
    }
    drain();
    throughput();

    std::printf("seed %d: %" PRIu64 " cycles, %" PRIu64 " read bursts, %" PRIu64 " read beats (%" PRIu64
                " errored), %" PRIu64 " write bursts (%" PRIu64 " errored), %" PRIu64
                " interleaved R beats, %" PRIu64 " B ahead of older writes, %" PRIu64
                " W beats ahead of their AW\n",
                seed, now_, read_bursts_, read_beats_, read_error_beats_, write_bursts_, write_error_bursts_,
                interleaves_, b_reorders_, w_ahead_beats_);
    std::printf("seed %d: longest wait below floor", seed);
    for (int c = 0; c < kReadClients; ++c) std::printf(" %s %d", kReadName[c], max_floor_wait_[c]);
    std::printf(" (%" PRIu64 " cycles checked); most bursts held", floor_checks_);
    for (int c = 0; c < kReadClients; ++c) std::printf(" %s %d", kReadName[c], max_held_[c]);
    std::printf("; longest write wait %d\n", max_aw_wait_);
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    int seed = 1;
    bool overlap_probe = false;
    for (int i = 1; i < argc; ++i) {
        if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::atoi(argv[i] + 6);
        if (std::strcmp(argv[i], "+overlap_probe") == 0) overlap_probe = true;
    }
    try {
        Bench bench(static_cast<uint64_t>(seed) * 7919 + 17, context.get(), overlap_probe);
        bench.run(seed);
        sfec_write_coverage(context.get());
    } catch (const Failure& failure) {
        std::printf("FAIL seed %d: %s\n", seed, failure.text.c_str());
        return 1;
    }
    std::printf("PASS seed %d\n", seed);
    return 0;
}
