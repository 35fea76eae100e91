// Stored words of the RAM macro models and copies of the three-copy registers, for upset tests
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "model.h"

class VerilatedContext;

namespace tsk {

class Backdoor {
 public:
  explicit Backdoor(VerilatedContext* context) : context_(context) {}

  // Finds every macro model and three-copy register below the top by the variable that the
  // harness's configuration file makes public, and throws when a table or count RAM copy has
  // no macro
  void scan();

  // The stored word of a table or count RAM word, in the low bits of its macro row. A
  // histogram word's address is 256 m + 64 (r % 4) + bin for the slice's RAM m.
  uint64_t read(const WordPlace& place);
  void write(const WordPlace& place, uint64_t word);
  void flip(const WordPlace& place, uint64_t mask) { write(place, read(place) ^ mask); }
  // The macro row of a word, as "instance.mem[row]"
  std::string where(const WordPlace& place);

  struct Register {
    std::string path;  // instance path below the top
    int width = 0;
  };
  const std::vector<Register>& registers() const { return registers_; }
  // Index of the three-copy register whose path ends with suffix, -1 when there is none
  int find_register(const std::string& suffix) const;
  bool copy_bit(int reg, int copy, int bit);
  void flip_copy_bit(int reg, int copy, int bit);

  // Every macro instance found, by instance path below the top
  std::vector<std::string> macros() const;

 private:
  // An unpacked array variable: mem[rows] of a macro model or copy_q[3] of a register
  struct Array {
    std::string path;  // instance path below the top
    void* handle = nullptr;  // simulator's handle of the variable
    int elements = 0, bits = 0;
  };
  struct Ram {
    std::vector<const Array*> tiles;  // by depth tile
  };

  void found(const std::string& scope, const std::string& var, void* handle, int elements,
             int bits);
  void select();
  const Array& tile(const WordPlace& place, int& row);
  std::vector<uint32_t> get(const Array& a, int index);
  void put(const Array& a, int index, const std::vector<uint32_t>& words);

  VerilatedContext* context_;
  bool scanned_ = false;
  std::vector<Array> mems_;
  std::vector<Array> copies_;
  std::map<std::pair<int, int>, Ram> rams_;  // table and copy, the histogram's by 3 s + m
  std::vector<Register> registers_;
};

}  // namespace tsk
