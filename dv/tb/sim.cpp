#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>

#include "tb.h"
#include "../coverage/sfec_coverage.h"

// Cycle stamp of the group probe's reports
static const Sim* group_clock = nullptr;

// SIMULATION CORE
Sim::Sim(int argc, char** argv, uint64_t seed) : context(new VerilatedContext), rng(seed) {
  group_clock = this;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  top.reset(new Vsfec_top(context.get()));
  top->clk = 0;
  top->rst_n = 0;
  top->eval();
}

Sim::~Sim() {
  group_clock = nullptr;
  top->final();
  sfec_write_coverage(context.get());
}

void Sim::step() {
  if (cycle >= watchdog) fail("watchdog expired after %llu cycles", (unsigned long long)cycle);
  top->rst_n = in_reset ? 0 : 1;
  for (Agent* agent : agents_) agent->drive();
  top->clk = 0;
  top->eval();
  context->timeInc(1);
  for (Agent* agent : agents_) agent->sample();
  top->clk = 1;
  top->eval();
  context->timeInc(1);
  if (context->gotError() || context->gotFinish()) fail("assertion or $stop in the design");
  cycle++;
}

void Sim::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Sim::wait_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  uint64_t limit = cycle + timeout;
  while (!done()) {
    if (cycle >= limit) fail("timed out after %llu cycles waiting for %s", (unsigned long long)timeout, what);
    step();
  }
}

void Sim::apply_reset(int cycles, const std::function<void()>& during) {
  in_reset = true;
  reset_start = cycle;
  for (Agent* agent : agents_) agent->reset();
  if (during) during();
  run(cycles);
  in_reset = false;
  reset_end = cycle;
}

void Sim::fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  char text[2048];
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("FAIL %s: cycle %llu: %s\n", test_name.c_str(), (unsigned long long)cycle, text);
  fflush(stdout);
  std::_Exit(1);
}

void Sim::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  char text[2048];
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("%s: %s\n", test_name.c_str(), text);
  fflush(stdout);
}

// DECODE SPANS
std::vector<DecodeSpan> decode_spans;

extern "C" void sfec_decode_span(int engine, int cycles, int z, int single) {
  decode_spans.push_back({engine, uint32_t(cycles), uint32_t(z), single != 0});
}

// GROUP CLOSES
std::vector<GroupClose> group_closes;

extern "C" void sfec_group_close(int engine, int bank, int segments, int capacity, int reason, int z, int max_iter,
                                 int wait) {
  group_closes.push_back({group_clock ? group_clock->cycle : 0, engine, bank, segments, capacity, GroupReason(reason),
                          uint32_t(z), uint32_t(max_iter), uint32_t(wait)});
}

// SPARSE MEMORY
// Bytes never written read as a fixed function of their address, so the design and the
// model see the same stale contents.
static uint8_t background(uint64_t address) {
  uint64_t x = address * 0x9E3779B97F4A7C15ull;
  x ^= x >> 29;
  return uint8_t(x >> 23);
}

uint8_t Memory::read(uint64_t address) const {
  auto page = pages_.find(address >> 12);
  if (page == pages_.end()) return background(address);
  return page->second[address & 0xFFF];
}

void Memory::write(uint64_t address, uint8_t value) {
  auto page = pages_.find(address >> 12);
  if (page == pages_.end()) {
    Page fresh;
    uint64_t base = address & ~0xFFFull;
    for (int i = 0; i < 4096; i++) fresh[i] = background(base + i);
    page = pages_.emplace(address >> 12, fresh).first;
  }
  page->second[address & 0xFFF] = value;
}

void Memory::read_block(uint64_t address, size_t count, uint8_t* out) const {
  for (size_t i = 0; i < count; i++) out[i] = read(address + i);
}

void Memory::write_block(uint64_t address, size_t count, const uint8_t* data) {
  for (size_t i = 0; i < count; i++) write(address + i, data[i]);
}

std::vector<uint8_t> Memory::bytes(uint64_t address, size_t count) const {
  std::vector<uint8_t> out(count);
  read_block(address, count, out.data());
  return out;
}

uint32_t Memory::read32(uint64_t address) const {
  uint8_t b[4];
  read_block(address, 4, b);
  return uint32_t(b[0]) | uint32_t(b[1]) << 8 | uint32_t(b[2]) << 16 | uint32_t(b[3]) << 24;
}

void Memory::write32(uint64_t address, uint32_t value) {
  for (int i = 0; i < 4; i++) write(address + i, uint8_t(value >> (8 * i)));
}

bool Memory::load_image(const std::string& path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  uint64_t header[2];
  while (in.read(reinterpret_cast<char*>(header), sizeof header)) {
    std::vector<uint8_t> data(header[1]);
    in.read(reinterpret_cast<char*>(data.data()), header[1]);
    write_block(header[0], data.size(), data.data());
  }
  return true;
}

void Memory::copy_from(const Memory& other, uint64_t address, size_t count) {
  for (size_t i = 0; i < count; i++) write(address + i, other.read(address + i));
}

// AXI4-LITE MASTER
void AxiLite::start_read(uint32_t address) {
  read_pending_ = true;
  ar_done_ = false;
  ar_address_ = address;
}

void AxiLite::start_write(uint32_t address, uint32_t data, uint8_t strobe) {
  if (stream_busy()) sim_.fail("register write of 0x%03x started while streamed writes are open", address);
  write_pending_ = true;
  aw_done_ = false;
  w_done_ = false;
  aw_address_ = address;
  w_data_ = data;
  w_strobe_ = strobe;
  write_presented = write_accepted = write_answered = 0;
}

uint32_t AxiLite::read(uint32_t address, uint8_t* resp) {
  start_read(address);
  sim_.wait_until([this] { return !read_pending_; }, 2000, "an AXI4-Lite read");
  if (resp) *resp = last_rresp;
  else if (last_rresp != 0) sim_.fail("register read of 0x%03x returned response %d", address, last_rresp);
  return last_rdata;
}

void AxiLite::write(uint32_t address, uint32_t data, uint8_t strobe, uint8_t* resp) {
  start_write(address, data, strobe);
  sim_.wait_until([this] { return !write_pending_; }, 2000, "an AXI4-Lite write");
  if (resp) *resp = last_bresp;
  else if (last_bresp != 0) sim_.fail("register write of 0x%03x returned response %d", address, last_bresp);
}

void AxiLite::drive() {
  auto* top = sim_.top.get();
  if (pin) pin(*this);
  bool eager = no_gaps_once;
  if (read_pending_ && !ar_done_ && !arvalid_) arvalid_ = eager || !sim_.chance(gap_probability);
  if (write_pending_ && !aw_done_ && !awvalid_) awvalid_ = eager || !sim_.chance(gap_probability);
  if (write_pending_ && !w_done_ && !wvalid_) wvalid_ = eager || !sim_.chance(gap_probability);
  rready_ = eager || sim_.chance(ready_probability);
  bready_ = eager || (bready_high && write_pending_) || sim_.chance(ready_probability);
  no_gaps_once = false;
  if (write_pending_ && !write_presented && (awvalid_ || wvalid_)) write_presented = sim_.cycle;

  // Streamed writes
  if (stream_next && !write_pending_ && !stream_aw_ && !stream_w_ && stream_next(stream_address_, stream_data_))
    stream_aw_ = stream_w_ = true;
  if (stream_busy()) bready_ = true;

  top->s_axil_araddr = arvalid_ ? ar_address_ : uint32_t(sim_.uniform(0, 0xFFF)) & ~3u;
  top->s_axil_arvalid = arvalid_;
  top->s_axil_awaddr = awvalid_ ? aw_address_ : stream_aw_ ? stream_address_ : uint32_t(sim_.uniform(0, 0xFFF)) & ~3u;
  top->s_axil_awvalid = awvalid_ || stream_aw_;
  top->s_axil_wdata = wvalid_ ? w_data_ : stream_w_ ? stream_data_ : uint32_t(sim_.rng());
  top->s_axil_wstrb = wvalid_ ? w_strobe_ : 0xF;
  top->s_axil_wvalid = wvalid_ || stream_w_;
  top->s_axil_rready = rready_;
  top->s_axil_bready = bready_;
}

void AxiLite::sample() {
  auto* top = sim_.top.get();
  if (sim_.in_reset) {
    if (top->s_axil_awready || top->s_axil_wready || top->s_axil_arready)
      sim_.fail("AXI4-Lite ready asserted while rst_n is low (AWREADY %d, WREADY %d, ARREADY %d)",
                int(top->s_axil_awready), int(top->s_axil_wready), int(top->s_axil_arready));
    if (top->s_axil_bvalid || top->s_axil_rvalid)
      sim_.fail("AXI4-Lite response valid while rst_n is low (BVALID %d, RVALID %d)", int(top->s_axil_bvalid),
                int(top->s_axil_rvalid));
    return;
  }
  if (arvalid_ && top->s_axil_arready) {
    arvalid_ = false;
    ar_done_ = true;
  }
  if (awvalid_ && top->s_axil_awready) {
    awvalid_ = false;
    aw_done_ = true;
  }
  if (wvalid_ && top->s_axil_wready) {
    wvalid_ = false;
    w_done_ = true;
  }
  if (write_pending_ && aw_done_ && w_done_ && !write_accepted) write_accepted = sim_.cycle;
  bool streaming = stream_aw_ || stream_w_;
  if (stream_aw_ && top->s_axil_awready) stream_aw_ = false;
  if (stream_w_ && top->s_axil_wready) stream_w_ = false;
  if (streaming && !stream_aw_ && !stream_w_) stream_open_.push_back({stream_address_, stream_data_});
  if (top->s_axil_rvalid && rready_) {
    if (!read_pending_ || !ar_done_) sim_.fail("AXI4-Lite read data without a read request");
    last_rdata = top->s_axil_rdata;
    last_rresp = top->s_axil_rresp;
    read_pending_ = false;
  }
  if (top->s_axil_bvalid && bready_ && !stream_open_.empty()) {
    auto [address, data] = stream_open_.front();
    stream_open_.pop_front();
    if (top->s_axil_bresp != 0)
      sim_.fail("streamed write of 0x%08x to 0x%03x returned response %d", data, address, top->s_axil_bresp);
    stream_writes++;
    if (stream_answered) stream_answered(address, data);
  } else if (top->s_axil_bvalid && bready_) {
    if (!write_pending_ || !aw_done_ || !w_done_) sim_.fail("AXI4-Lite write response before the write");
    last_bresp = top->s_axil_bresp;
    write_answered = sim_.cycle;
    write_pending_ = false;
  }
}

void AxiLite::reset() {
  read_pending_ = write_pending_ = false;
  arvalid_ = awvalid_ = wvalid_ = false;
  stream_aw_ = stream_w_ = false;
  stream_open_.clear();
}
