// Register map read from the header and the specification

#pragma once

#include <algorithm>
#include <cctype>
#include <cstdint>
#include <fstream>
#include <map>
#include <optional>
#include <regex>
#include <string>
#include <vector>

namespace qf::regs {

enum class Access { ReadOnly, ReadWrite, WriteOneClear, WriteOneSet, Unknown };

struct Field {
  std::string reg;
  std::string name;
  uint32_t offset = 0;
  int lsb = 0;
  int width = 0;
  Access access = Access::Unknown;
  std::optional<uint32_t> reset;
  int channel = -1;
  std::string meaning;

  uint32_t mask() const { return width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1) << lsb; }
};

inline std::string upper(std::string text) {
  for (char& ch : text) ch = static_cast<char>(std::toupper(static_cast<unsigned char>(ch)));
  return text;
}

inline std::string trim(const std::string& text) {
  const size_t begin = text.find_first_not_of(" \t`*");
  if (begin == std::string::npos) return "";
  const size_t end = text.find_last_not_of(" \t`*");
  return text.substr(begin, end - begin + 1);
}

inline Access access_of(const std::string& text) {
  const std::string t = upper(trim(text));
  if (t == "RO" || t == "R" || t == "QF_ACCESS_RO") return Access::ReadOnly;
  if (t == "RW" || t == "R/W" || t == "QF_ACCESS_RW") return Access::ReadWrite;
  if (t == "W1C" || t == "RW1C" || t == "QF_ACCESS_W1C") return Access::WriteOneClear;
  if (t == "W1S" || t == "RW1S" || t == "QF_ACCESS_W1S") return Access::WriteOneSet;
  return Access::Unknown;
}

inline const char* access_name(Access access) {
  switch (access) {
    case Access::ReadOnly: return "RO";
    case Access::ReadWrite: return "RW";
    case Access::WriteOneClear: return "W1C";
    case Access::WriteOneSet: return "W1S";
    default: return "?";
  }
}

inline uint32_t number(const std::string& text) { return static_cast<uint32_t>(std::stoul(trim(text), nullptr, 0)); }

// Fields of the generated header, with per-channel registers expanded as NAME0, NAME1, NAME2
inline std::vector<Field> load_header(const std::string& path, std::string* error) {
  std::ifstream in(path);
  if (!in) {
    *error = "cannot open " + path;
    return {};
  }
  struct Reg {
    std::string name;
    bool per_channel = false;
    uint32_t base = 0;
    uint32_t stride = 0;
    std::vector<Field> fields;
  };
  std::vector<Reg> regs;
  const std::regex block(R"(^/\* ([A-Z0-9_]+)(, one per channel)? \*/)");
  const std::regex offset(R"(^#define QF_([A-Z0-9_]+)_OFFSET (0x[0-9A-Fa-f]+)u)");
  const std::regex offset_fn(R"(^#define QF_([A-Z0-9_]+)_OFFSET\(c\) \((0x[0-9A-Fa-f]+)u)");
  const std::regex stride(R"(^#define QF_([A-Z0-9_]+)_STRIDE (0x[0-9A-Fa-f]+)u)");
  const std::regex item(R"(^#define QF_([A-Z0-9_]+)_(LSB|WIDTH|ACCESS|RESET) (\S+))");
  std::string line;
  while (std::getline(in, line)) {
    std::smatch m;
    if (std::regex_search(line, m, block)) {
      const std::string name = m[1];
      if (name.find("ACCESS") != std::string::npos || line.find("register map") != std::string::npos) continue;
      regs.push_back({name, m[2].matched, 0, 0, {}});
    } else if (regs.empty()) {
      continue;
    } else if (std::regex_search(line, m, offset_fn) || std::regex_search(line, m, offset)) {
      regs.back().base = number(m[2]);
    } else if (std::regex_search(line, m, stride)) {
      regs.back().stride = number(m[2]);
    } else if (std::regex_search(line, m, item)) {
      Reg& reg = regs.back();
      const std::string prefix = reg.name + "_";
      std::string full = m[1];
      if (full.rfind(prefix, 0) != 0) continue;
      const std::string name = full.substr(prefix.size());
      auto found = std::find_if(reg.fields.begin(), reg.fields.end(), [&](const Field& f) { return f.name == name; });
      if (found == reg.fields.end()) {
        reg.fields.push_back(Field{reg.name, name});
        found = reg.fields.end() - 1;
      }
      std::string value = m[3];
      if (!value.empty() && value.back() == 'u') value.pop_back();
      if (m[2] == "LSB") found->lsb = static_cast<int>(number(value));
      if (m[2] == "WIDTH") found->width = static_cast<int>(number(value));
      if (m[2] == "ACCESS") found->access = access_of(value);
      if (m[2] == "RESET") found->reset = number(value);
    }
  }

  // Expand per-channel registers
  std::vector<Field> fields;
  for (const Reg& reg : regs) {
    const int copies = reg.per_channel ? 3 : 1;
    for (int c = 0; c < copies; ++c)
      for (Field f : reg.fields) {
        f.reg = reg.per_channel ? reg.name + std::to_string(c) : reg.name;
        f.offset = reg.base + reg.stride * static_cast<uint32_t>(c);
        if (reg.per_channel) f.channel = c;
        fields.push_back(f);
      }
  }
  if (fields.empty()) *error = "no fields in " + path;
  return fields;
}

// Read a text file into lines, with an error when it cannot be opened
inline bool read_lines(const std::string& path, std::vector<std::string>& lines, std::string* error) {
  std::ifstream in(path);
  if (!in) {
    *error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(in, line)) lines.push_back(line);
  return true;
}

// Rows of every list-table in the specification whose header names offset, field, bits and access columns
inline std::vector<Field> load_spec(const std::string& path, std::string* error) {
  std::vector<std::string> lines;
  if (!read_lines(path, lines, error)) return {};

  // Split each list-table into rows of cells
  std::vector<Field> fields;
  for (size_t i = 0; i < lines.size(); ++i) {
    if (lines[i].find(".. list-table::") == std::string::npos) continue;
    std::string title = trim(lines[i].substr(lines[i].find("::") + 2));
    std::vector<std::vector<std::string>> rows;
    size_t k = i + 1;
    for (; k < lines.size(); ++k) {
      const std::string& text = lines[k];
      if (!text.empty() && text[0] != ' ') break;
      const size_t lead = text.find_first_not_of(' ');
      const std::string t = lead == std::string::npos ? "" : text.substr(lead);
      if (t.rfind("* -", 0) == 0) {
        rows.push_back({trim(t.substr(3))});
      } else if (t.rfind("-", 0) == 0) {
        if (!rows.empty()) rows.back().push_back(trim(t.substr(1)));
      } else if (!rows.empty() && !t.empty() && t[0] != ':') {
        rows.back().back() += " " + trim(t);
      }
    }
    if (rows.size() < 2) continue;

    // Find the columns by their header text
    int col_offset = -1, col_reg = -1, col_field = -1, col_bits = -1, col_access = -1, col_reset = -1, col_meaning = -1;
    for (size_t c = 0; c < rows[0].size(); ++c) {
      const std::string h = upper(rows[0][c]);
      if (h.find("OFFSET") != std::string::npos || h.find("ADDRESS") != std::string::npos) col_offset = int(c);
      else if (h.find("REGISTER") != std::string::npos) col_reg = int(c);
      else if (h.find("FIELD") != std::string::npos) col_field = int(c);
      else if (h.find("BIT") != std::string::npos) col_bits = int(c);
      else if (h.find("ACCESS") != std::string::npos) col_access = int(c);
      else if (h.find("RESET") != std::string::npos) col_reset = int(c);
      else if (h.find("MEANING") != std::string::npos) col_meaning = int(c);
    }
    if (col_field < 0 || col_bits < 0 || col_access < 0) continue;

    // A table titled with a register name and offset, or rows that carry them
    std::string reg = col_reg < 0 ? title : "";
    uint32_t base = 0;
    const std::regex title_offset(R"((0x[0-9A-Fa-f]+))");
    std::smatch m;
    if (std::regex_search(title, m, title_offset)) base = number(m[1]);
    for (size_t r = 1; r < rows.size(); ++r) {
      const auto& row = rows[r];
      auto cell = [&](int c) { return c >= 0 && size_t(c) < row.size() ? row[size_t(c)] : std::string(); };
      if (!cell(col_reg).empty()) reg = cell(col_reg);
      if (!cell(col_offset).empty()) {
        std::smatch o;
        std::string text = cell(col_offset);
        if (std::regex_search(text, o, title_offset)) base = number(o[1]);
      }
      Field f;
      f.reg = upper(trim(reg));
      f.name = upper(trim(cell(col_field)));
      f.offset = base;
      const std::regex bits(R"((\d+)(?::(\d+))?)");
      std::smatch b;
      std::string bit_text = cell(col_bits);
      if (!std::regex_search(bit_text, b, bits)) continue;
      const int high = std::stoi(b[1]);
      const int low = b[2].matched ? std::stoi(b[2]) : high;
      f.lsb = low;
      f.width = high - low + 1;
      f.access = access_of(cell(col_access));
      f.meaning = cell(col_meaning);
      const std::string reset = trim(cell(col_reset));
      if (!reset.empty() && (std::isdigit(static_cast<unsigned char>(reset[0])))) {
        try {
          f.reset = number(reset);
        } catch (...) {
        }
      }
      fields.push_back(f);
    }
  }
  if (fields.empty()) *error = "no register table in " + path;
  return fields;
}

// Reset values of a unit's configuration table, the list-table below the heading Configuration (``cfg.UNIT``).
// A row may name several fields with one reset value each, in the same order.
inline std::map<std::string, uint32_t> load_unit_resets(const std::string& path, const std::string& unit,
                                                        std::string* error) {
  std::vector<std::string> lines;
  if (!read_lines(path, lines, error)) return {};

  // Find the heading, then the first list-table after it
  const std::string heading = "Configuration (``cfg." + unit + "``)";
  size_t i = 0;
  while (i < lines.size() && trim(lines[i]) != heading) ++i;
  while (i < lines.size() && lines[i].find(".. list-table::") == std::string::npos) ++i;
  if (i >= lines.size()) {
    *error = "no configuration table for cfg." + unit;
    return {};
  }

  // Split the table into rows of cells
  std::vector<std::vector<std::string>> rows;
  for (size_t k = i + 1; k < lines.size(); ++k) {
    const std::string& text = lines[k];
    if (!text.empty() && text[0] != ' ') break;
    const size_t lead = text.find_first_not_of(' ');
    const std::string t = lead == std::string::npos ? "" : text.substr(lead);
    if (t.rfind("* -", 0) == 0) {
      rows.push_back({t.substr(3)});
    } else if (t.rfind("-", 0) == 0) {
      if (!rows.empty()) rows.back().push_back(t.substr(1));
    } else if (!rows.empty() && !t.empty() && t[0] != ':') {
      rows.back().back() += " " + t;
    }
  }
  int col_field = -1, col_reset = -1;
  if (!rows.empty())
    for (size_t c = 0; c < rows[0].size(); ++c) {
      const std::string h = upper(rows[0][c]);
      if (h.find("FIELD") != std::string::npos) col_field = int(c);
      if (h.find("RESET") != std::string::npos) col_reset = int(c);
    }
  if (col_field < 0 || col_reset < 0) {
    *error = "configuration table of cfg." + unit + " has no field or reset column";
    return {};
  }

  // Pair the quoted names of each row with its comma-separated values
  std::map<std::string, uint32_t> resets;
  const std::regex name(R"(``(\w+)``)");
  for (size_t r = 1; r < rows.size(); ++r) {
    if (size_t(std::max(col_field, col_reset)) >= rows[r].size()) continue;
    std::vector<std::string> names;
    const std::string& cell = rows[r][size_t(col_field)];
    for (auto it = std::sregex_iterator(cell.begin(), cell.end(), name); it != std::sregex_iterator(); ++it)
      names.push_back((*it)[1]);
    std::vector<std::string> values;
    std::string text = rows[r][size_t(col_reset)];
    size_t start = 0;
    while (start <= text.size()) {
      const size_t comma = text.find(',', start);
      values.push_back(trim(text.substr(start, comma == std::string::npos ? std::string::npos : comma - start)));
      if (comma == std::string::npos) break;
      start = comma + 1;
    }
    if (names.size() != values.size()) continue;
    for (size_t n = 0; n < names.size(); ++n) {
      try {
        resets[names[n]] = number(values[n]);
      } catch (...) {
      }
    }
  }
  if (resets.empty()) *error = "no reset values for cfg." + unit;
  return resets;
}

}  // namespace qf::regs
