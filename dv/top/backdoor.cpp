#include "backdoor.h"

#include <cstring>
#include <stdexcept>

#include "verilated.h"

// A Verilator build reaches public variables through its scope table. Other builds need VPI,
// which the harness then has to be built with.
#if VM_VPI
#include "verilated_vpi.h"
#define TSK_BACKDOOR_VPI 1
#elif __has_include("verilated_syms.h")
#include "verilated_syms.h"
#define TSK_BACKDOOR_SCOPES 1
#endif

namespace tsk {

namespace {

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

// Scope names carry the model's name and the top module's, both tsk_top
std::string below_top(std::string name) {
  while (name.compare(0, 8, "tsk_top.") == 0) name.erase(0, 8);
  return name;
}

#if TSK_BACKDOOR_VPI
std::string text(vpiHandle handle, int property) {
  const char* value = vpi_get_str(property, handle);
  return value ? value : "";
}
#endif

}  // namespace

void Backdoor::found(const std::string& scope, const std::string& var, void* handle,
                     int elements, int bits) {
  Array a{below_top(scope), handle, elements, bits};
  if (var == "mem") mems_.push_back(a);
  if (var == "copy_q") {
    copies_.push_back(a);
    registers_.push_back({a.path, bits});
  }
}

void Backdoor::scan() {
  Verilated::threadContextp(context_);
  mems_.clear();
  copies_.clear();
  rams_.clear();
  registers_.clear();
#if TSK_BACKDOOR_VPI
  // Generate blocks are internal scopes, not modules, and a variable's full name may carry a
  // prefix that its scope's lacks, so variables are found by their own name
  std::vector<vpiHandle> scopes;
  if (vpiHandle tops = vpi_iterate(vpiModule, nullptr))
    while (vpiHandle top = vpi_scan(tops)) scopes.push_back(top);
  for (size_t i = 0; i < scopes.size(); ++i) {
    vpiHandle children = vpi_iterate(vpiInternalScope, scopes[i]);
    if (!children) children = vpi_iterate(vpiModule, scopes[i]);
    if (children)
      while (vpiHandle child = vpi_scan(children)) scopes.push_back(child);
    vpiHandle vars = vpi_iterate(vpiReg, scopes[i]);
    if (!vars) continue;
    while (vpiHandle var = vpi_scan(vars)) {
      const std::string name = text(var, vpiName);
      if (name != "mem" && name != "copy_q") continue;
      vpiHandle first = vpi_handle_by_index(var, 0);
      if (!first) throw std::runtime_error("backdoor: " + text(var, vpiFullName) + " has no element 0");
      found(text(scopes[i], vpiFullName), name, var, vpi_get(vpiSize, var), vpi_get(vpiSize, first));
    }
  }
#elif TSK_BACKDOOR_SCOPES
  for (const auto& [name, scope] : *context_->scopeNameMap()) {
    if (!scope->varsp()) continue;
    for (auto& [var_name, var] : *scope->varsp()) {
      const std::string v = var_name;
      if ((v != "mem" && v != "copy_q") || var.udims() != 1) continue;
      found(name, v, const_cast<VerilatedVar*>(&var), var.elements(1), int(var.entBits()));
    }
  }
#else
  throw std::runtime_error("backdoor: this harness build reaches no variable of the design");
#endif
  if (mems_.empty() || copies_.empty())
    throw std::runtime_error("backdoor: no public macro or register copy, is upset.vlt in the build?");
  select();
  scanned_ = true;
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
      for (const Array& a : mems_) {
        if (a.path.compare(0, prefix.size(), prefix) != 0) continue;
        const size_t close = a.path.find(']', prefix.size());
        const int d = std::stoi(a.path.substr(prefix.size(), close - prefix.size()));
        if (d >= int(r.tiles.size())) r.tiles.resize(d + 1, nullptr);
        if (r.tiles[d])
          throw std::runtime_error("backdoor: two macros in depth tile " + std::to_string(d) +
                                   " of " + ram_path(table, copy));
        r.tiles[d] = &a;
      }
      int covered = 0;
      for (const Array* t : r.tiles) covered += t ? t->elements : 0;
      if (r.tiles.empty() || !r.tiles[0] || covered < words)
        throw std::runtime_error("backdoor: " + std::string(shape.name) + " copy " +
                                 std::to_string(copy) + " has " + std::to_string(covered) +
                                 " macro rows of " + std::to_string(words) + " at " +
                                 ram_path(table, copy) + ".g_macro.g_depth[*]");
    }
  }
}

const Backdoor::Array& Backdoor::tile(const WordPlace& place, int& row) {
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
  const Ram& r = rams_.at({place.table, copy});
  const int depth = r.tiles.front()->elements;
  row = addr % depth;
  if (addr / depth >= int(r.tiles.size()) || !r.tiles[addr / depth])
    throw std::runtime_error("backdoor: no macro for word " + std::to_string(place.addr) + " of " +
                             shape.name + " copy " + std::to_string(place.copy));
  return *r.tiles[addr / depth];
}

std::vector<uint32_t> Backdoor::get(const Array& a, int index) {
  Verilated::threadContextp(context_);
  std::vector<uint32_t> words((a.bits + 31) / 32, 0);
#if TSK_BACKDOOR_VPI
  vpiHandle element = vpi_handle_by_index(static_cast<vpiHandle>(a.handle), index);
  s_vpi_value v;
  v.format = vpiVectorVal;
  vpi_get_value(element, &v);
  for (size_t i = 0; i < words.size(); ++i) words[i] = uint32_t(v.value.vector[i].aval);
#elif TSK_BACKDOOR_SCOPES
  const VerilatedVar* var = static_cast<const VerilatedVar*>(a.handle);
  const void* element = var->datapAdjustIndex(var->datap(), 1, index);
  std::memcpy(words.data(), element, std::min<size_t>(var->entSize(), 4 * words.size()));
#endif
  if (a.bits % 32) words.back() &= (1u << (a.bits % 32)) - 1;
  return words;
}

void Backdoor::put(const Array& a, int index, const std::vector<uint32_t>& words) {
  Verilated::threadContextp(context_);
#if TSK_BACKDOOR_VPI
  vpiHandle element = vpi_handle_by_index(static_cast<vpiHandle>(a.handle), index);
  std::vector<s_vpi_vecval> vec(words.size());
  for (size_t i = 0; i < words.size(); ++i) {
    vec[i].aval = words[i];
    vec[i].bval = 0;
  }
  s_vpi_value v;
  v.format = vpiVectorVal;
  v.value.vector = vec.data();
  vpi_put_value(element, &v, nullptr, vpiNoDelay);
#elif TSK_BACKDOOR_SCOPES
  const VerilatedVar* var = static_cast<const VerilatedVar*>(a.handle);
  void* element = var->datapAdjustIndex(var->datap(), 1, index);
  std::vector<uint8_t> bytes(var->entSize(), 0);
  std::memcpy(bytes.data(), words.data(), std::min<size_t>(bytes.size(), 4 * words.size()));
  std::memcpy(element, bytes.data(), bytes.size());
#endif
  if (get(a, index) != words)
    throw std::runtime_error("backdoor: write of " + a.path + " element " + std::to_string(index) +
                             " did not land");
}

uint64_t Backdoor::read(const WordPlace& place) {
  int row = 0;
  const Array& a = tile(place, row);
  const std::vector<uint32_t> words = get(a, row);
  return words[0] | (words.size() > 1 ? uint64_t(words[1]) << 32 : 0);
}

void Backdoor::write(const WordPlace& place, uint64_t word) {
  int row = 0;
  const Array& a = tile(place, row);
  std::vector<uint32_t> words = get(a, row);
  words[0] = uint32_t(word);
  if (words.size() > 1) words[1] = uint32_t(word >> 32);
  if (a.bits % 32) words.back() &= (1u << (a.bits % 32)) - 1;
  put(a, row, words);
}

std::string Backdoor::where(const WordPlace& place) {
  int row = 0;
  const std::string path = tile(place, row).path;
  return path + ".mem[" + std::to_string(row) + "]";
}

std::vector<std::string> Backdoor::macros() const {
  std::vector<std::string> list;
  for (const Array& a : mems_) list.push_back(a.path);
  return list;
}

int Backdoor::find_register(const std::string& suffix) const {
  for (size_t i = 0; i < registers_.size(); ++i) {
    const std::string& p = registers_[i].path;
    if (p.size() >= suffix.size() && p.compare(p.size() - suffix.size(), suffix.size(), suffix) == 0)
      return int(i);
  }
  return -1;
}

bool Backdoor::copy_bit(int reg, int copy, int bit) {
  if (!scanned_) scan();
  const Array& a = copies_.at(reg);
  if (bit < 0 || bit >= a.bits || copy < 0 || copy >= a.elements)
    throw std::runtime_error("backdoor: no bit " + std::to_string(bit) + " in copy " +
                             std::to_string(copy) + " of " + a.path);
  return get(a, copy)[bit / 32] >> (bit % 32) & 1;
}

void Backdoor::flip_copy_bit(int reg, int copy, int bit) {
  const bool before = copy_bit(reg, copy, bit);
  const Array& a = copies_.at(reg);
  std::vector<uint32_t> words = get(a, copy);
  words[bit / 32] ^= 1u << (bit % 32);
  put(a, copy, words);
  if (copy_bit(reg, copy, bit) == before)
    throw std::runtime_error("backdoor: flip of " + a.path + " did not land");
}

}  // namespace tsk
