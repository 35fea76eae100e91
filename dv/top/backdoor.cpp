#include "backdoor.h"

#include <stdexcept>

#include "verilated.h"

// The harness around the netlist is built without VPI, and no test there injects upsets
#if VM_VPI
#include "verilated_vpi.h"

namespace tsk {

namespace {

const char* const kMacroNames[] = {"fakeram7_256x34", "fakeram7_2048x39", "fakeregfile_64x64"};

// RAM instance of a table or count RAM copy, below the top
std::string ram_path(int table, int copy) {
  const std::string s = std::to_string(copy);
  switch (table) {
    case kTableOffset:
      return "u_tcorr.g_slice[" + s + "].u_slice.u_offset";
    case kTableWalk:
      return "u_tcorr.g_slice[" + s + "].u_slice.u_walk";
    case kTablePath:
      return "u_tcorr.g_slice[" + s + "].u_slice.u_path";
    case kTableWeight:
      return "u_weight.g_slice[" + s + "].u_slice.u_weight";
    case kTableThrDelayed:
      return "u_classify.g_copy[" + s + "].g_table[0].u_thr";
    case kTableThrEarly:
      return "u_classify.g_copy[" + s + "].g_table[1].u_thr";
    case kTableTauIso:
      return "u_classify.g_copy[" + s + "].u_iso";
    case kTableHist:
      return "u_monitor.u_hist.g_slice[" + std::to_string(copy / 3) + "].u_slice.g_bank[" +
             std::to_string(copy % 3) + "].u_bank";
    default:
      return "u_monitor.u_hist.g_slice[" + s + "].u_slice.u_servo_count.u_counts";
  }
}

std::string text(void* handle, int property) {
  const char* value = vpi_get_str(property, static_cast<vpiHandle>(handle));
  return value ? value : "";
}

}  // namespace

void Backdoor::scan() {
  Verilated::threadContextp(context_);
  macros_.clear();
  mems_.clear();
  rams_.clear();
  registers_.clear();
  register_handles_.clear();
  top_.clear();
  vpiHandle tops = vpi_iterate(vpiModule, nullptr);
  if (!tops) throw std::runtime_error("backdoor: no top module, is the harness built with VPI?");
  while (vpiHandle top = vpi_scan(tops)) {
    if (text(top, vpiDefName) == "tsk_top" || top_.empty()) top_ = text(top, vpiFullName) + ".";
    walk(top, 0);
  }
  select();
  scanned_ = true;
}

void Backdoor::walk(void* scope, int level) {
  if (level > 24) return;
  // Generate blocks are internal scopes, not modules
  vpiHandle children = vpi_iterate(vpiInternalScope, static_cast<vpiHandle>(scope));
  if (!children) children = vpi_iterate(vpiModule, static_cast<vpiHandle>(scope));
  if (!children) return;
  while (vpiHandle child = vpi_scan(children)) {
    const std::string def = text(child, vpiDefName), full = text(child, vpiFullName);
    const std::string below = full.compare(0, top_.size(), top_) == 0 ? full.substr(top_.size())
                                                                     : full;
    bool macro = false;
    for (const char* name : kMacroNames) macro = macro || def == name;
    if (macro) {
      macros_[below] = def;
      const std::string name = full + ".mem";
      vpiHandle mem = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
      if (!mem)
        throw std::runtime_error("backdoor: " + name + " is not public, is upset.vlt in the build?");
      mems_[below] = mem;
    } else if (def == "tsk_tmr_reg") {
      const std::string name = full + ".copy_q";
      vpiHandle var = vpi_handle_by_name(const_cast<PLI_BYTE8*>(name.c_str()), nullptr);
      if (!var)
        throw std::runtime_error("backdoor: " + name + " is not public, is upset.vlt in the build?");
      RegisterHandle h;
      h.var = var;
      Register r;
      r.path = below;
      vpiHandle first = vpi_handle_by_index(var, 0);
      if (first) {
        r.width = vpi_get(vpiSize, first);
      } else {
        // Copies packed into one vector, copy 0 in the low bits
        h.unpacked = false;
        r.width = vpi_get(vpiSize, var) / 3;
      }
      registers_.push_back(r);
      register_handles_.push_back(h);
    }
    walk(child, level + 1);
  }
}

// Every table and count RAM copy must have all of its depth tiles
void Backdoor::select() {
  for (int table = 0; table < kUpsetTables; ++table) {
    const TableShape& shape = table_shape(table);
    const int rams = table == kTableHist ? 3 * shape.copies : shape.copies;
    const int words = table == kTableHist ? 256 : shape.words;
    for (int copy = 0; copy < rams; ++copy) {
      const std::string prefix = ram_path(table, copy) + ".g_macro.g_depth[";
      Ram& r = rams_[{table, copy}];
      for (const auto& [path, mem] : mems_) {
        if (path.compare(0, prefix.size(), prefix) != 0) continue;
        const size_t close = path.find(']', prefix.size());
        const int d = std::stoi(path.substr(prefix.size(), close - prefix.size()));
        if (d >= int(r.tiles.size())) r.tiles.resize(d + 1);
        if (r.tiles[d].mem)
          throw std::runtime_error("backdoor: two macros in depth tile " + std::to_string(d) +
                                   " of " + ram_path(table, copy));
        r.tiles[d].mem = mem;
        r.tiles[d].depth = vpi_get(vpiSize, static_cast<vpiHandle>(mem));
      }
      int covered = 0;
      for (const Tile& t : r.tiles) covered += t.mem ? t.depth : 0;
      if (r.tiles.empty() || covered < words)
        throw std::runtime_error("backdoor: " + std::string(shape.name) + " copy " +
                                 std::to_string(copy) + " has " + std::to_string(covered) +
                                 " macro rows of " + std::to_string(words) + " at " +
                                 ram_path(table, copy) + ".g_macro.g_depth[*]");
    }
  }
}

Backdoor::Ram& Backdoor::ram(const WordPlace& place, int& row) {
  if (!scanned_) scan();
  const TableShape& shape = table_shape(place.table);
  if (place.copy < 0 || place.copy >= shape.copies || place.addr < 0 || place.addr >= shape.words)
    throw std::runtime_error("backdoor: no word " + std::to_string(place.addr) + " in copy " +
                             std::to_string(place.copy) + " of " + shape.name);
  int copy = place.copy, addr = place.addr;
  if (place.table == kTableHist) {
    copy = 3 * place.copy + addr / 256;
    addr %= 256;
  }
  Ram& r = rams_.at({place.table, copy});
  const int depth = r.tiles.front().depth;
  row = addr % depth;
  if (!r.tiles[addr / depth].mem)
    throw std::runtime_error("backdoor: no macro for word " + std::to_string(place.addr) +
                             " of " + shape.name + " copy " + std::to_string(place.copy));
  return r;
}

void* Backdoor::word_handle(const WordPlace& place) {
  int row = 0;
  Ram& r = ram(place, row);
  const int copy_addr = place.table == kTableHist ? place.addr % 256 : place.addr;
  Tile& tile = r.tiles[copy_addr / r.tiles.front().depth];
  vpiHandle word = vpi_handle_by_index(static_cast<vpiHandle>(tile.mem), row);
  if (!word) throw std::runtime_error("backdoor: no row " + std::to_string(row) + " in " + where(place));
  return word;
}

std::string Backdoor::where(const WordPlace& place) {
  int row = 0;
  Ram& r = ram(place, row);
  const int copy_addr = place.table == kTableHist ? place.addr % 256 : place.addr;
  const int d = copy_addr / r.tiles.front().depth;
  for (const auto& [path, mem] : mems_)
    if (mem == r.tiles[d].mem) return path + ".mem[" + std::to_string(row) + "]";
  return "?";
}

std::vector<uint32_t> Backdoor::get_words(void* handle) {
  s_vpi_value v;
  v.format = vpiVectorVal;
  vpi_get_value(static_cast<vpiHandle>(handle), &v);
  const int size = vpi_get(vpiSize, static_cast<vpiHandle>(handle));
  std::vector<uint32_t> words((size + 31) / 32);
  for (size_t i = 0; i < words.size(); ++i) words[i] = uint32_t(v.value.vector[i].aval);
  if (size % 32) words.back() &= (1u << (size % 32)) - 1;
  return words;
}

void Backdoor::put_words(void* handle, const std::vector<uint32_t>& words) {
  std::vector<s_vpi_vecval> vec(words.size());
  for (size_t i = 0; i < words.size(); ++i) vec[i] = {PLI_INT32(words[i]), 0};
  s_vpi_value v;
  v.format = vpiVectorVal;
  v.value.vector = vec.data();
  vpi_put_value(static_cast<vpiHandle>(handle), &v, nullptr, vpiNoDelay);
}

uint64_t Backdoor::get(void* handle) {
  const std::vector<uint32_t> words = get_words(handle);
  return words[0] | (words.size() > 1 ? uint64_t(words[1]) << 32 : 0);
}

void Backdoor::put(void* handle, uint64_t value) {
  std::vector<uint32_t> words = get_words(handle);
  words[0] = uint32_t(value);
  if (words.size() > 1) words[1] = uint32_t(value >> 32);
  put_words(handle, words);
}

uint64_t Backdoor::read(const WordPlace& place) {
  Verilated::threadContextp(context_);
  return get(word_handle(place));
}

void Backdoor::write(const WordPlace& place, uint64_t word) {
  Verilated::threadContextp(context_);
  put(word_handle(place), word);
  if (get(word_handle(place)) != word)
    throw std::runtime_error("backdoor: write of " + where(place) + " did not land");
}

int Backdoor::find_register(const std::string& suffix) const {
  for (size_t i = 0; i < registers_.size(); ++i) {
    const std::string& p = registers_[i].path;
    if (p.size() >= suffix.size() && p.compare(p.size() - suffix.size(), suffix.size(), suffix) == 0)
      return int(i);
  }
  return -1;
}

// The copies of a register are its copy_q array, or one vector with copy 0 in the low bits
bool Backdoor::copy_bit(int reg, int copy, int bit) {
  Verilated::threadContextp(context_);
  const RegisterHandle& h = register_handles_.at(reg);
  const int width = registers_.at(reg).width;
  if (bit < 0 || bit >= width || copy < 0 || copy > 2)
    throw std::runtime_error("backdoor: no bit " + std::to_string(bit) + " in copy " +
                             std::to_string(copy) + " of " + registers_.at(reg).path);
  const int index = h.unpacked ? bit : width * copy + bit;
  void* handle = h.unpacked ? vpi_handle_by_index(static_cast<vpiHandle>(h.var), copy) : h.var;
  return get_words(handle)[index / 32] >> (index % 32) & 1;
}

void Backdoor::flip_copy_bit(int reg, int copy, int bit) {
  const bool before = copy_bit(reg, copy, bit);
  const RegisterHandle& h = register_handles_.at(reg);
  const int width = registers_.at(reg).width;
  const int index = h.unpacked ? bit : width * copy + bit;
  void* handle = h.unpacked ? vpi_handle_by_index(static_cast<vpiHandle>(h.var), copy) : h.var;
  std::vector<uint32_t> words = get_words(handle);
  words[index / 32] ^= 1u << (index % 32);
  put_words(handle, words);
  if (copy_bit(reg, copy, bit) == before)
    throw std::runtime_error("backdoor: flip of " + registers_.at(reg).path + " did not land");
}

}  // namespace tsk

#else

namespace tsk {

void Backdoor::scan() { throw std::runtime_error("backdoor: the harness is built without VPI"); }
uint64_t Backdoor::read(const WordPlace&) { scan(); return 0; }
void Backdoor::write(const WordPlace&, uint64_t) { scan(); }
std::string Backdoor::where(const WordPlace&) { return "?"; }
int Backdoor::find_register(const std::string&) const { return -1; }
bool Backdoor::copy_bit(int, int, int) { scan(); return false; }
void Backdoor::flip_copy_bit(int, int, int) { scan(); }

}  // namespace tsk

#endif
