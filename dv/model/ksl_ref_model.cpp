// =============================================================================
// ksl_ref_model.cpp : reference model of the dual build
// =============================================================================
#include "ksl_ref_model.h"

#include <algorithm>
#include <cctype>
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <limits>
#include <sstream>

namespace ksl_model {

// -----------------------------------------------------------------------------
// Codes and names
// -----------------------------------------------------------------------------
namespace {

struct PortRange {
    int first;
    int count;
    int port;
};

const PortRange kPorts[] = {
    {0, 10, 1},
    {10, 9, 2},
    {19, 5, 3},
    {24, 10, 4},
    {34, 10, 5},
    {44, 1, 6},
};

const char* const kFieldNames[kFieldCount] = {
    "i.arvalid", "i.arid", "i.araddr", "i.arlen", "i.arsize", "i.arburst", "i.arlock", "i.arcache", "i.arprot", "i.rready",
    "d.awvalid", "d.awid", "d.awaddr", "d.awlen", "d.awsize", "d.awburst", "d.awlock", "d.awcache", "d.awprot",
    "d.wvalid", "d.wdata", "d.wstrb", "d.wlast", "d.bready",
    "d.arvalid", "d.arid", "d.araddr", "d.arlen", "d.arsize", "d.arburst", "d.arlock", "d.arcache", "d.arprot", "d.rready",
    "r.valid", "r.pc", "r.insn", "r.rd_addr", "r.rd_data", "r.csr_we", "r.csr_addr", "r.csr_data", "r.trap", "r.cause",
    "halt_ack",
};

const uint16_t kShadowCsrs[] = {0x300, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343, 0x7C0, 0x7C1};

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

// Cycles between a planned fault and its arrival at the collector, and the
// margins within which the model allows either outcome of a timing race
constexpr uint64_t kDetectionSlack  = 16;
constexpr uint64_t kWindowSlack     = 400;
constexpr uint64_t kRollbackOverlap = 400;

} // namespace

uint8_t field_code(int field) {
    for (const PortRange& range : kPorts)
        if (field >= range.first && field < range.first + range.count)
            return static_cast<uint8_t>((range.port << 4) | (field - range.first));
    return 0;
}

int code_field(uint8_t code) {
    int port = code >> 4;
    int index = code & 0xF;
    for (const PortRange& range : kPorts)
        if (range.port == port && index < range.count) return range.first + index;
    return -1;
}

std::string code_name(uint8_t code) {
    char text[48];
    int field = code_field(code);
    std::snprintf(text, sizeof text, "0x%02x (%s)", code, field >= 0 ? kFieldNames[field] : "invalid");
    return text;
}

std::string source_name(int source) {
    static const char* const names[] = {
        "lockstep mismatch", "rollback escalation", "log departure", "shadow correctable",
        "shadow uncorrectable", "write-queue overflow", "unshadowed CSR write", "write bus error",
        "protocol violation", "configuration integrity", "drain time-out", "halt time-out",
        "watchdog", "dead link", "self-test failure", "software alarm",
        "voter disagreement", "voter uncorrectable", "alarm packet parity", "restore time-out",
        "disagreement in a restore", "mode register difference"};
    if (source >= 0 && source < 22) return names[source];
    if (source >= 32) return "alarm " + std::to_string(source - 32);
    return "reserved " + std::to_string(source);
}

uint32_t info_mask(int source) {
    static const uint32_t masks[] = {
        0x000000FFu, 0xFFFF000Fu, 0x000FFFFFu, 0x000000FFu, 0x000000FFu, 0x00000000u, 0x00000FFFu, 0xFFFFFFFFu,
        0xFFFFFFFFu, 0x0000003Fu, 0x00000000u, 0x00000000u, 0x00000000u, 0x0000001Fu, 0x00007FFFu, 0x00000000u,
        0x0000033Fu, 0x0000003Fu, 0x000003FFu, 0x00000000u, 0x0000033Fu, 0x00000007u,
    };
    if (source < 0 || source >= static_cast<int>(sizeof masks / sizeof masks[0])) return 0;
    return masks[source];
}

uint32_t escalation_info(uint32_t cause, unsigned rollbacks) {
    return (std::min(rollbacks, 0xFFFFu) << 16) | (cause & 0xFu);
}

const char* tri_name(Tri value) {
    switch (value) {
    case Tri::kNo: return "no";
    case Tri::kYes: return "yes";
    default: return "either";
    }
}

std::string describe(const Access& access) {
    char text[128];
    std::snprintf(text, sizeof text, "%s %s addr 0x%08x size %d strb 0x%x data 0x%08x%s",
                  access.write ? "write" : "read ", access.device ? "device" : "memory",
                  access.addr, 1 << access.size, access.strobe, access.data,
                  access.error ? " error" : "");
    return text;
}

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------
bool Config::is_normal(uint32_t addr) const {
    for (const Window& window : windows) {
        uint32_t mask = window.mask & 0xFFFFF000u;
        if (window.enable && (addr & mask) == (window.base & mask)) return true;
    }
    return false;
}

int p2_index(uint16_t address) {
    if (address >= kRegCtrl && address <= kRegWdgClose && address % 4 == 0) return (address - kRegCtrl) / 4;
    if (address >= kRegWinBase0 && address < kRegWinBase0 + 8 * kWindowCount && address % 4 == 0)
        return 8 + (address - kRegWinBase0) / 4;
    if (address >= kRegReactInt0 && address < kRegReactInt0 + 16 && address % 4 == 0)
        return 16 + (address - kRegReactInt0) / 4;
    if (address >= kRegReactExt0 && address < kRegReactExt0 + 64 && address % 4 == 0)
        return 20 + (address - kRegReactExt0) / 4;
    if (address == kRegRestoreTmo) return 36;
    if (address == kRegHbPeriod) return 37;
    return -1;
}

uint16_t p2_address(int index) {
    if (index < 0 || index >= kP2Count) return 0;
    if (index < 8) return static_cast<uint16_t>(kRegCtrl + 4 * index);
    if (index < 16) return static_cast<uint16_t>(kRegWinBase0 + 4 * (index - 8));
    if (index < 20) return static_cast<uint16_t>(kRegReactInt0 + 4 * (index - 16));
    if (index < 36) return static_cast<uint16_t>(kRegReactExt0 + 4 * (index - 20));
    return index == 36 ? kRegRestoreTmo : kRegHbPeriod;
}

uint32_t Config::react_int_stored(int k, uint32_t value, bool split_build) {
    uint32_t mask = 0;
    for (int nibble = 0; nibble < 8; nibble++)
        if (8 * k + nibble < kSrcReservedFirst || (split_build && 8 * k + nibble == kSrcMode)) mask |= 7u << (4 * nibble);
    return value & mask;
}

Config Config::split_lock(bool split) {
    Config config;
    config.split_build = true;
    config.split_mode = split;
    config.react_int[2] = 0x00555153u;
    return config;
}

uint32_t Config::mode_status(unsigned count) const {
    if (!split_build) return 0;
    return (std::min(count, 0xFFFFu) << 16) | 2u | (split_mode ? 1u : 0u);
}

bool Config::apb_refused(uint16_t address, uint32_t data) const {
    if (!split_mode) return false;
    return (address == kRegSwCmd && (data & 1u)) || address == kRegInjCmp;
}

void Config::set_reaction(int source, int code) {
    bool stored = source < kSrcReservedFirst || source >= kSrcInternal || (split_build && source == kSrcMode);
    if (!stored) return;
    uint32_t& word = source < kSrcInternal ? react_int[source / 8] : react_ext[(source - kSrcInternal) / 8];
    int nibble = source % 8;
    word = (word & ~(0xFu << (4 * nibble))) | ((static_cast<uint32_t>(code) & 7u) << (4 * nibble));
}

int Config::reaction(int source) const {
    int code = stored_reaction(source);
    return split_mode && code == kReactRollback ? kReactReset : code;
}

int Config::stored_reaction(int source) const {
    if (source == kSrcEscalation) return kReactFailSafe;
    bool stored = source < kSrcReservedFirst || source >= kSrcInternal || (split_build && source == kSrcMode);
    if (!stored) return kReactDisabled;
    uint32_t word;
    int nibble;
    if (source < 32) {
        word = react_int[source / 8];
        nibble = source % 8;
    } else {
        word = react_ext[(source - 32) / 8];
        nibble = (source - 32) % 8;
    }
    int value = static_cast<int>((word >> (4 * nibble)) & 7u);
    return value >= kReactFailSafe ? kReactFailSafe : value;
}

std::vector<std::pair<uint16_t, uint32_t>> Config::apb_writes() const {
    std::vector<std::pair<uint16_t, uint32_t>> writes = {
        {kRegCtrl, ctrl},
        {kRegRbWindow, rb_window},
        {kRegDrainTmo, drain_timeout},
        {kRegHaltTmo, halt_timeout},
    };
    for (int n = 0; n < kWindowCount; n++) {
        uint32_t base = (windows[n].base & 0xFFFFF000u) | (windows[n].enable ? 1u : 0u);
        writes.push_back({static_cast<uint16_t>(kRegWinBase0 + 8 * n), base});
        writes.push_back({static_cast<uint16_t>(kRegWinBase0 + 8 * n + 4), windows[n].mask & 0xFFFFF000u});
    }
    for (int k = 0; k < 4; k++) writes.push_back({static_cast<uint16_t>(kRegReactInt0 + 4 * k), react_int[k]});
    return writes;
}

bool csr_shadowed(uint16_t csr) {
    return std::find(std::begin(kShadowCsrs), std::end(kShadowCsrs), csr) != std::end(kShadowCsrs);
}

// -----------------------------------------------------------------------------
// Instruction decode
// -----------------------------------------------------------------------------
bool decode_memory(uint32_t insn, MemKind& kind, int& size, bool& is_signed) {
    kind = MemKind::kNone;
    size = 0;
    is_signed = false;
    if ((insn & 3u) != 3u) {
        uint32_t quadrant = insn & 3u;
        uint32_t funct3 = (insn >> 13) & 7u;
        if ((quadrant == 0 || quadrant == 2) && funct3 == 2) {
            kind = MemKind::kLoad;
            size = 2;
            return true;
        }
        if ((quadrant == 0 || quadrant == 2) && funct3 == 6) {
            kind = MemKind::kStore;
            size = 2;
            return true;
        }
        return false;
    }
    uint32_t opcode = insn & 0x7Fu;
    uint32_t funct3 = (insn >> 12) & 7u;
    if (opcode == 0x03) {
        static const int sizes[8] = {0, 1, 2, -1, 0, 1, -1, -1};
        if (sizes[funct3] < 0) return false;
        kind = MemKind::kLoad;
        size = sizes[funct3];
        is_signed = funct3 < 4 && funct3 != 2;
        return true;
    }
    if (opcode == 0x23 && funct3 <= 2) {
        kind = MemKind::kStore;
        size = static_cast<int>(funct3);
        return true;
    }
    return false;
}

int decode_csr_write(uint32_t insn) {
    if ((insn & 0x7Fu) != 0x73u) return -1;
    uint32_t funct3 = (insn >> 12) & 7u;
    uint32_t source = (insn >> 15) & 0x1Fu;
    int csr = static_cast<int>(insn >> 20);
    switch (funct3) {
    case 1:
    case 5:
        return csr;
    case 2:
    case 3:
    case 6:
    case 7:
        return source != 0 ? csr : -1;
    default:
        return -1;
    }
}

// -----------------------------------------------------------------------------
// Spike log
// -----------------------------------------------------------------------------
namespace {

struct TrapName {
    const char* name;
    uint8_t     cause;
};

const TrapName kTrapNames[] = {
    {"trap_instruction_address_misaligned", 0},
    {"trap_instruction_access_fault", 1},
    {"trap_illegal_instruction", 2},
    {"trap_breakpoint", 3},
    {"trap_load_address_misaligned", 4},
    {"trap_load_access_fault", 5},
    {"trap_store_address_misaligned", 6},
    {"trap_store_access_fault", 7},
    {"trap_user_ecall", 8},
    {"trap_supervisor_ecall", 9},
    {"trap_machine_ecall", 11},
    {"trap_instruction_page_fault", 12},
    {"trap_load_page_fault", 13},
    {"trap_store_page_fault", 15},
};

bool parse_hex(const std::string& token, uint64_t& value) {
    if (token.size() < 3 || token[0] != '0' || (token[1] != 'x' && token[1] != 'X')) return false;
    char* end = nullptr;
    value = std::strtoull(token.c_str() + 2, &end, 16);
    return end && *end == '\0';
}

} // namespace

bool parse_spike_log(const std::string& path, uint32_t start_pc, Trace& trace, std::string& error) {
    std::ifstream input(path);
    if (!input) {
        error = "cannot open " + path;
        return false;
    }
    trace.records.clear();
    trace.source = path;

    bool started = false;
    uint64_t line_number = 0;
    uint32_t disasm_pc = 0;
    uint32_t disasm_insn = 0;
    bool disasm_valid = false;
    std::string line;

    while (std::getline(input, line)) {
        line_number++;
        if (line.compare(0, 4, "core") != 0) continue;
        size_t colon = line.find(':');
        if (colon == std::string::npos) continue;
        std::istringstream fields(line.substr(colon + 1));
        std::vector<std::string> tokens;
        for (std::string token; fields >> token;) tokens.push_back(token);
        if (tokens.empty()) continue;

        // Exception or interrupt entry
        if (tokens[0] == "exception") {
            size_t epc_at = line.find("epc ");
            size_t name_end = line.find(", epc");
            if (epc_at == std::string::npos || name_end == std::string::npos) {
                error = path + ":" + std::to_string(line_number) + ": unparsed trap line";
                return false;
            }
            size_t name_start = line.find("exception ") + 10;
            std::string name = line.substr(name_start, name_end - name_start);
            uint64_t epc = 0;
            if (!parse_hex(line.substr(epc_at + 4), epc)) {
                error = path + ":" + std::to_string(line_number) + ": bad epc";
                return false;
            }
            if (!started) continue;
            Retired record;
            record.line = line_number;
            record.pc = static_cast<uint32_t>(epc);
            record.trap = true;
            if (name.compare(0, 11, "interrupt #") == 0) {
                record.cause = static_cast<uint8_t>(0x80u | (std::atoi(name.c_str() + 11) & 0x7F));
            } else {
                bool known = false;
                for (const TrapName& trap : kTrapNames)
                    if (name == trap.name) {
                        record.cause = trap.cause;
                        known = true;
                    }
                if (!known && name.compare(0, 6, "trap #") == 0) {
                    record.cause = static_cast<uint8_t>(std::atoi(name.c_str() + 6) & 0x7F);
                    known = true;
                }
                if (!known) {
                    error = path + ":" + std::to_string(line_number) + ": unknown trap " + name;
                    return false;
                }
            }
            if (disasm_valid && disasm_pc == record.pc) record.insn = disasm_insn;
            trace.records.push_back(record);
            continue;
        }
        if (tokens[0] == "tval") {
            uint64_t value = 0;
            if (tokens.size() >= 2 && parse_hex(tokens[1], value) && started && !trace.records.empty() &&
                trace.records.back().trap)
                trace.records.back().tval = static_cast<uint32_t>(value);
            continue;
        }
        if (tokens[0] == ">>>>") continue;

        // Disassembly line of -l: "0xPC (0xINSN) mnemonic"
        uint64_t value = 0;
        if (parse_hex(tokens[0], value)) {
            uint64_t insn = 0;
            if (tokens.size() >= 2 && tokens[1].size() > 3 && tokens[1][0] == '(' &&
                parse_hex(tokens[1].substr(1, tokens[1].size() - 2), insn)) {
                disasm_pc = static_cast<uint32_t>(value);
                disasm_insn = static_cast<uint32_t>(insn);
                disasm_valid = true;
            }
            continue;
        }

        // Commit line: "P 0xPC (0xINSN) updates"
        if (tokens.size() < 3 || tokens[0].size() != 1 || !std::isdigit(static_cast<unsigned char>(tokens[0][0])))
            continue;
        uint64_t pc = 0;
        uint64_t insn = 0;
        if (!parse_hex(tokens[1], pc) || tokens[2].size() < 4 || tokens[2].front() != '(' ||
            !parse_hex(tokens[2].substr(1, tokens[2].size() - 2), insn)) {
            error = path + ":" + std::to_string(line_number) + ": unparsed commit line";
            return false;
        }
        if (!started) {
            if (static_cast<uint32_t>(pc) != start_pc) continue;
            started = true;
        }

        Retired record;
        record.line = line_number;
        record.pc = static_cast<uint32_t>(pc);
        record.insn = static_cast<uint32_t>(insn);
        record.length = (tokens[2].size() - 2 - 2) <= 4 ? 2 : 4;
        if ((record.insn & 3u) == 3u) record.length = 4;

        for (size_t i = 3; i < tokens.size(); i++) {
            const std::string& token = tokens[i];
            uint64_t operand = 0;
            if (token == "mem") {
                if (i + 1 >= tokens.size() || !parse_hex(tokens[i + 1], operand)) {
                    error = path + ":" + std::to_string(line_number) + ": bad mem operand";
                    return false;
                }
                record.mem_addr = static_cast<uint32_t>(operand);
                i++;
                uint64_t data = 0;
                if (i + 1 < tokens.size() && parse_hex(tokens[i + 1], data)) {
                    record.mem = MemKind::kStore;
                    record.mem_data = static_cast<uint32_t>(data);
                    size_t digits = tokens[i + 1].size() - 2;
                    record.mem_size = digits <= 2 ? 0 : digits <= 4 ? 1 : 2;
                    i++;
                } else {
                    record.mem = MemKind::kLoad;
                }
            } else if (token.size() >= 2 && token[0] == 'x' && std::isdigit(static_cast<unsigned char>(token[1]))) {
                if (i + 1 >= tokens.size() || !parse_hex(tokens[i + 1], operand)) {
                    error = path + ":" + std::to_string(line_number) + ": bad register operand";
                    return false;
                }
                record.rd = std::atoi(token.c_str() + 1);
                record.rd_data = static_cast<uint32_t>(operand);
                record.rd_logged = true;
                i++;
            } else if (token.size() >= 2 && token[0] == 'c' && std::isdigit(static_cast<unsigned char>(token[1]))) {
                if (i + 1 >= tokens.size() || !parse_hex(tokens[i + 1], operand)) {
                    error = path + ":" + std::to_string(line_number) + ": bad CSR operand";
                    return false;
                }
                record.csr_writes.push_back({static_cast<uint16_t>(std::atoi(token.c_str() + 1)),
                                             static_cast<uint32_t>(operand)});
                i++;
            } else {
                error = path + ":" + std::to_string(line_number) + ": unknown token " + token;
                return false;
            }
        }

        // Width and signedness come from the instruction, Spike prints neither for loads
        MemKind kind;
        int size;
        bool is_signed;
        if (record.mem != MemKind::kNone) {
            if (!decode_memory(record.insn, kind, size, is_signed) || kind != record.mem) {
                error = path + ":" + std::to_string(line_number) + ": memory access of a non-memory instruction";
                return false;
            }
            if (record.mem == MemKind::kStore && size != record.mem_size) {
                error = path + ":" + std::to_string(line_number) + ": store width disagrees with the opcode";
                return false;
            }
            record.mem_size = size;
            record.mem_signed = is_signed;
        }
        trace.records.push_back(record);
    }
    if (!started) {
        error = path + ": no commit at the start pc";
        return false;
    }
    return true;
}

// -----------------------------------------------------------------------------
// Memory image
// -----------------------------------------------------------------------------
void MemoryImage::write(uint32_t addr, uint8_t value) {
    std::vector<uint8_t>& page = pages_[addr & 0xFFFFF000u];
    if (page.empty()) page.assign(4096, 0);
    page[addr & 0xFFFu] = value;
}

uint8_t MemoryImage::read(uint32_t addr) const {
    auto found = pages_.find(addr & 0xFFFFF000u);
    return found == pages_.end() ? 0 : found->second[addr & 0xFFFu];
}

void MemoryImage::write_bytes(uint32_t addr, const uint8_t* data, size_t length) {
    for (size_t i = 0; i < length; i++) write(addr + static_cast<uint32_t>(i), data[i]);
}

void MemoryImage::write_lanes(uint32_t addr_aligned, uint32_t data, uint8_t strobe) {
    for (int lane = 0; lane < 4; lane++)
        if (strobe & (1u << lane)) write(addr_aligned + lane, static_cast<uint8_t>(data >> (8 * lane)));
}

uint32_t MemoryImage::read_word(uint32_t addr_aligned) const {
    uint32_t value = 0;
    for (int lane = 0; lane < 4; lane++) value |= static_cast<uint32_t>(read(addr_aligned + lane)) << (8 * lane);
    return value;
}

std::vector<uint32_t> MemoryImage::diff(const MemoryImage& other, uint32_t low, uint32_t high,
                                        const std::set<uint32_t>& ignore, size_t limit) const {
    std::vector<uint32_t> result;
    std::set<uint32_t> pages;
    for (const auto& page : pages_) pages.insert(page.first);
    for (const auto& page : other.pages_) pages.insert(page.first);
    for (uint32_t base : pages) {
        for (uint32_t offset = 0; offset < 4096; offset++) {
            uint32_t addr = base + offset;
            if (addr < low || addr >= high || ignore.count(addr)) continue;
            if (read(addr) != other.read(addr)) {
                result.push_back(addr);
                if (result.size() >= limit) return result;
            }
        }
    }
    return result;
}

// -----------------------------------------------------------------------------
// ELF loader (32-bit little endian)
// -----------------------------------------------------------------------------
namespace {

template <typename T> T load_le(const std::vector<uint8_t>& file, size_t offset) {
    T value = 0;
    for (size_t i = 0; i < sizeof(T); i++) value |= static_cast<T>(file[offset + i]) << (8 * i);
    return value;
}

} // namespace

bool load_elf(const std::string& path, ElfImage& image, std::string& error) {
    std::ifstream input(path, std::ios::binary);
    if (!input) {
        error = "cannot open " + path;
        return false;
    }
    std::vector<uint8_t> file((std::istreambuf_iterator<char>(input)), std::istreambuf_iterator<char>());
    if (file.size() < 52 || std::memcmp(file.data(), "\x7f" "ELF", 4) != 0 || file[4] != 1 || file[5] != 1) {
        error = path + ": not a 32-bit little-endian ELF";
        return false;
    }
    image.entry = load_le<uint32_t>(file, 24);
    uint32_t program_offset = load_le<uint32_t>(file, 28);
    uint32_t section_offset = load_le<uint32_t>(file, 32);
    uint16_t program_size = load_le<uint16_t>(file, 42);
    uint16_t program_count = load_le<uint16_t>(file, 44);
    uint16_t section_size = load_le<uint16_t>(file, 46);
    uint16_t section_count = load_le<uint16_t>(file, 48);

    // Loadable segments
    for (uint16_t n = 0; n < program_count; n++) {
        size_t header = program_offset + static_cast<size_t>(n) * program_size;
        if (header + 32 > file.size()) {
            error = path + ": truncated program header";
            return false;
        }
        if (load_le<uint32_t>(file, header) != 1) continue;
        uint32_t offset = load_le<uint32_t>(file, header + 4);
        uint32_t paddr = load_le<uint32_t>(file, header + 12);
        uint32_t file_size = load_le<uint32_t>(file, header + 16);
        uint32_t memory_size = load_le<uint32_t>(file, header + 20);
        if (static_cast<size_t>(offset) + file_size > file.size()) {
            error = path + ": truncated segment";
            return false;
        }
        image.memory.write_bytes(paddr, file.data() + offset, file_size);
        for (uint32_t i = file_size; i < memory_size; i++) image.memory.write(paddr + i, 0);
    }

    // Symbols
    for (uint16_t n = 0; n < section_count; n++) {
        size_t header = section_offset + static_cast<size_t>(n) * section_size;
        if (header + 40 > file.size()) break;
        if (load_le<uint32_t>(file, header + 4) != 2) continue;
        uint32_t offset = load_le<uint32_t>(file, header + 16);
        uint32_t size = load_le<uint32_t>(file, header + 20);
        uint32_t link = load_le<uint32_t>(file, header + 24);
        size_t strings_header = section_offset + static_cast<size_t>(link) * section_size;
        if (strings_header + 40 > file.size()) break;
        uint32_t strings = load_le<uint32_t>(file, strings_header + 16);
        for (uint32_t entry = offset; entry + 16 <= offset + size && entry + 16 <= file.size(); entry += 16) {
            uint32_t name = load_le<uint32_t>(file, entry);
            uint32_t value = load_le<uint32_t>(file, entry + 4);
            if (name == 0 || strings + name >= file.size()) continue;
            image.symbols[reinterpret_cast<const char*>(file.data() + strings + name)] = value;
        }
    }
    return true;
}

// -----------------------------------------------------------------------------
// Architectural prediction
// -----------------------------------------------------------------------------
bool RefModel::address_errors(uint32_t addr, bool write) const {
    for (const DeviceErrorRule& rule : error_rules_)
        if (addr >= rule.low && addr < rule.high && (write ? rule.write : rule.read)) return true;
    return false;
}

bool RefModel::error_write_applies(uint32_t addr) const {
    for (const DeviceErrorRule& rule : error_rules_)
        if (addr >= rule.low && addr < rule.high && rule.write) return rule.write_applies;
    return true;
}

bool RefModel::predict(const Trace& trace, Prediction& prediction, std::string& error) const {
    prediction.memory = initial_;
    prediction.traffic.clear();
    prediction.unshadowed_csr.clear();
    prediction.notes.clear();
    prediction.loads_faulted = 0;
    prediction.errors_dropped = 0;
    prediction.committed_memory = 0;
    uint32_t sequence = 0;
    size_t load_disagreements = 0;

    for (size_t index = 0; index < trace.records.size(); index++) {
        const Retired& record = trace.records[index];

        // Trapped load that was answered with an error
        if (record.trap) {
            if (record.cause == kCauseLoadFault && faults_before_access_.count(record.pc)) {
                continue;
            } else if (record.cause == kCauseLoadFault) {
                MemKind kind;
                int size;
                bool is_signed;
                if (!decode_memory(record.insn, kind, size, is_signed) || kind != MemKind::kLoad) {
                    error = trace.source + ":" + std::to_string(record.line) +
                            ": load access fault without the faulting instruction (log needs -l)";
                    return false;
                }
                Access access;
                access.write = false;
                access.device = !config_.is_normal(record.tval);
                access.addr = record.tval;
                access.size = size;
                access.strobe = static_cast<uint8_t>(((1u << (1u << size)) - 1u) << (record.tval & 3u));
                access.error = true;
                access.sequence = static_cast<uint8_t>(sequence++);
                access.record = index;
                prediction.loads_faulted++;
                prediction.committed_memory++;
                if (access.device && !answered_inside_.count(record.pc)) prediction.traffic.push_back(access);
            } else if (record.cause == 7) {
                prediction.notes.push_back("store access fault at pc " + std::to_string(record.pc) +
                                           ": stores never trap in the subsystem");
            }
            continue;
        }

        // Unshadowed CSR writes raise source 6
        int csr = decode_csr_write(record.insn);
        if (csr >= 0 && !csr_shadowed(static_cast<uint16_t>(csr)))
            prediction.unshadowed_csr.push_back(static_cast<uint32_t>(csr));

        if (record.mem == MemKind::kNone) continue;
        uint32_t lane = record.mem_addr & 3u;
        uint32_t bytes = 1u << record.mem_size;
        Access access;
        access.write = record.mem == MemKind::kStore;
        access.device = !config_.is_normal(record.mem_addr);
        access.addr = record.mem_addr;
        access.size = record.mem_size;
        access.strobe = static_cast<uint8_t>(((1u << bytes) - 1u) << lane);
        access.sequence = static_cast<uint8_t>(sequence++);
        access.record = index;
        prediction.committed_memory++;

        if (access.write) {
            uint32_t value = bytes == 4 ? record.mem_data : (record.mem_data & ((1u << (8 * bytes)) - 1u));
            access.data = value << (8 * lane);
            access.error = address_errors(record.mem_addr, true);
            access.updates_memory = !access.device && (!access.error || error_write_applies(record.mem_addr));
            if (access.updates_memory)
                prediction.memory.write_lanes(record.mem_addr & ~3u, access.data, access.strobe);
            prediction.traffic.push_back(access);
            continue;
        }

        // Loads: the log fixes the value, sign extension excluded
        if (record.rd_logged && record.rd != 0) {
            uint32_t value = bytes == 4 ? record.rd_data : (record.rd_data & ((1u << (8 * bytes)) - 1u));
            access.data = value << (8 * lane);
            access.data_mask = access.strobe;
        }
        // A load that needs its data traps on an error answer. A load into
        // x0 may retire first and commits as a load, so its answer is dropped.
        if (address_errors(record.mem_addr, false)) {
            access.error = true;
            if (record.rd == 0) prediction.errors_dropped++;
            else prediction.notes.push_back("load into x" + std::to_string(record.rd) +
                                            " at an error address retired without a trap");
        }
        if (access.device) {
            prediction.traffic.push_back(access);
        } else if (access.data_mask) {
            // Normal loads must see the image built so far
            uint32_t expected = 0;
            uint32_t seen = prediction.memory.read_word(record.mem_addr & ~3u);
            uint32_t byte_mask = 0;
            for (int byte = 0; byte < 4; byte++)
                if (access.data_mask & (1u << byte)) byte_mask |= 0xFFu << (8 * byte);
            expected = access.data & byte_mask;
            if ((seen & byte_mask) != expected && load_disagreements++ < 8) {
                char text[160];
                std::snprintf(text, sizeof text,
                              "load at pc 0x%08x addr 0x%08x: log 0x%08x, image 0x%08x (line %" PRIu64 ")",
                              record.pc, record.mem_addr, expected, seen & byte_mask, record.line);
                prediction.notes.push_back(text);
            }
        }
    }
    if (load_disagreements) {
        error = trace.source + ": " + std::to_string(load_disagreements) +
                " normal loads disagree with the predicted image";
        return false;
    }
    return true;
}

// -----------------------------------------------------------------------------
// Collector prediction
// -----------------------------------------------------------------------------
namespace {

struct CollectorEvent {
    int      source     = 0;
    uint32_t info       = 0;
    bool     info_known = true;
    uint64_t earliest   = 0;
    uint64_t latest     = kNever;
    unsigned count_min  = 1;
    unsigned count_max  = 1;
    int      follows    = -1;   // index of the event that raises this one a cycle later
};

} // namespace

void RefModel::predict_collector(const std::vector<FaultEvent>& plan, Prediction& prediction) const {
    CollectorExpect& expect = prediction.collector;
    expect = CollectorExpect();
    std::vector<CollectorEvent> events;
    std::vector<uint64_t> rollback_cycles;
    unsigned rollbacks_uncertain = 0;
    unsigned mode_differences = 0;
    bool stops_program = false;

    auto add = [&](int source, uint32_t info, bool info_known, uint64_t cycle, bool cycle_known,
                   unsigned count_min, unsigned count_max) {
        CollectorEvent event;
        event.source = source;
        event.info = info;
        event.info_known = info_known;
        event.earliest = cycle_known ? cycle : 0;
        event.latest = cycle_known ? cycle + kDetectionSlack : kNever;
        event.count_min = count_min;
        event.count_max = count_max;
        events.push_back(event);
    };

    // Faults named by the plan
    for (const FaultEvent& fault : plan) {
        switch (fault.kind) {
        // In split mode the compare reports every field equal, and INJ_CMP and SW_CMD bit 0 are refused
        case FaultEvent::Kind::kUpset:
            if (!fault.changed_output || config_.split_mode) break;
            add(kSrcMismatch, fault.first_code, true, fault.cycle, true, 1, 0xFFFF);
            break;
        case FaultEvent::Kind::kInjectCompare:
            if (config_.split_mode) break;
            add(kSrcMismatch, fault.first_code, true, fault.cycle, true, 1, 1);
            break;
        case FaultEvent::Kind::kSoftwareRollback:
            if (config_.split_mode || !config_.rollback_enabled()) break;
            rollback_cycles.push_back(fault.cycle);
            break;
        case FaultEvent::Kind::kModeUpset:
            if (!config_.split_build) break;
            mode_differences++;
            add(kSrcMode, fault.info & 7u, true, fault.cycle, true, 1, 1);
            break;
        case FaultEvent::Kind::kSoftwareAlarm:
            add(kSrcSwAlarm, 0, true, fault.cycle, true, 1, 1);
            break;
        case FaultEvent::Kind::kWriteError:
            add(kSrcWriteError, fault.info, true, fault.cycle, fault.cycle != 0, 1, 1);
            break;
        case FaultEvent::Kind::kConfigFlip:
            add(kSrcCfgInteg, fault.info, false, fault.cycle, true, 1, 1);
            break;
        case FaultEvent::Kind::kEccSingle:
            add(kSrcEccCe, fault.info, true, fault.cycle, true, 1, 1);
            break;
        case FaultEvent::Kind::kEccDouble:
            add(kSrcEccUe, fault.info, true, fault.cycle, true, 1, 1);
            break;
        case FaultEvent::Kind::kDeparture:
            add(kSrcDeparture, fault.info, fault.info != 0, fault.cycle, true, 1, 1);
            break;
        case FaultEvent::Kind::kSystemReset:
            break;
        case FaultEvent::Kind::kProtocol:
            add(kSrcProtocol, fault.info, true, fault.cycle, true, 1, 1);
            break;
        }
    }

    // Faults the program raises by itself, at cycles the model does not know
    for (uint32_t csr : prediction.unshadowed_csr) add(kSrcCsrUnshad, csr, true, 0, false, 1, 1);
    bool plan_has_write_errors = std::any_of(plan.begin(), plan.end(), [](const FaultEvent& fault) {
        return fault.kind == FaultEvent::Kind::kWriteError;
    });
    if (!plan_has_write_errors)
        for (const Access& access : prediction.traffic)
            if (access.write && access.error) add(kSrcWriteError, access.addr, true, 0, false, 1, 1);

    // A mismatch close behind another may fall into its rollback (absorbed) or
    // into its restore (counted again), so it is allowed either way.
    std::stable_sort(events.begin(), events.end(),
                     [](const CollectorEvent& a, const CollectorEvent& b) { return a.earliest < b.earliest; });
    uint64_t last_rollback = 0;
    bool any_rollback = false;
    for (CollectorEvent& event : events) {
        if (event.source != kSrcMismatch || !config_.rollback_enabled()) continue;
        if (any_rollback && event.earliest < last_rollback + kRollbackOverlap) {
            event.count_min = 0;
            rollbacks_uncertain++;
            continue;
        }
        rollback_cycles.push_back(event.earliest);
        last_rollback = event.earliest;
        any_rollback = true;
    }

    // Reactions
    for (const CollectorEvent& event : events) {
        int reaction = config_.reaction(event.source);
        if (event.source < 32) (event.count_min ? expect.sticky_must : expect.sticky_may) |= 1u << event.source;

        // A mismatch starts the rollback itself, whatever its reaction says
        if (event.source == kSrcMismatch && reaction == kReactRollback) continue;
        switch (reaction) {
        case kReactIrq:
            expect.irq_fault = Tri::kYes;
            break;
        case kReactNmi:
            prediction.notes.push_back("NMI reaction changes the program path; the trace no longer applies");
            break;
        case kReactRollback:
            // A collector rollback never restarts a running one
            if (config_.rollback_enabled()) rollbacks_uncertain++;
            break;
        case kReactReset:
            expect.reset_request = Tri::kYes;
            break;
        case kReactFailSafe:
            expect.fail_safe = Tri::kYes;
            stops_program = true;
            break;
        default:
            break;
        }
    }

    // With CTRL bit 0 clear the first mismatch event finds the sequencer idle
    // and escalates with cause 6, a cycle after the event
    if (!config_.split_mode && !config_.rollback_enabled()) {
        for (size_t index = 0; index < events.size(); index++) {
            const CollectorEvent& mismatch = events[index];
            if (mismatch.source != kSrcMismatch || mismatch.count_min == 0) continue;
            CollectorEvent event;
            event.source = kSrcEscalation;
            event.info = escalation_info(kEscalateRollbackOff, static_cast<unsigned>(rollback_cycles.size()));
            event.earliest = mismatch.earliest + 1;
            event.latest = mismatch.latest == kNever ? kNever : mismatch.latest + 1;
            event.follows = static_cast<int>(index);
            events.push_back(event);
            expect.sticky_must |= 1u << kSrcEscalation;
            expect.fail_safe = Tri::kYes;
            expect.escalation_known = true;
            expect.escalation_word = event.info;
            stops_program = true;
            break;
        }
    }

    // Escalation: three rollbacks within RB_WINDOW cycles
    std::sort(rollback_cycles.begin(), rollback_cycles.end());
    unsigned rollbacks_before_escalation = static_cast<unsigned>(rollback_cycles.size());
    Tri escalation = Tri::kNo;
    for (size_t i = 2; i < rollback_cycles.size(); i++) {
        uint64_t span = rollback_cycles[i] - rollback_cycles[i - 2];
        if (span + kWindowSlack < config_.rb_window) {
            escalation = Tri::kYes;
            rollbacks_before_escalation = static_cast<unsigned>(i);
            break;
        }
        if (span < config_.rb_window + kWindowSlack && escalation == Tri::kNo) {
            escalation = Tri::kEither;
            rollbacks_before_escalation = static_cast<unsigned>(i);
        }
    }
    if (rollbacks_uncertain) escalation = escalation == Tri::kYes ? Tri::kYes : Tri::kEither;

    expect.rollbacks_min = static_cast<unsigned>(rollback_cycles.size());
    expect.rollbacks_max = static_cast<unsigned>(rollback_cycles.size()) + rollbacks_uncertain;
    if (escalation != Tri::kNo) {
        expect.rollbacks_min = std::min(expect.rollbacks_min, rollbacks_before_escalation);
        CollectorEvent event;
        event.source = kSrcEscalation;
        event.info_known = false;
        event.earliest = rollback_cycles.empty() ? 0 : rollback_cycles[std::min<size_t>(2, rollback_cycles.size() - 1)];
        event.count_min = escalation == Tri::kYes ? 1 : 0;
        events.push_back(event);
        if (escalation == Tri::kYes) {
            expect.sticky_must |= 1u << kSrcEscalation;
            expect.fail_safe = Tri::kYes;
            stops_program = true;
        } else {
            expect.sticky_may |= 1u << kSrcEscalation;
            if (expect.fail_safe == Tri::kNo) expect.fail_safe = Tri::kEither;
            expect.traffic_complete = false;
        }
    }
    expect.sticky_may |= expect.sticky_must;
    if (stops_program) expect.traffic_complete = false;
    expect.mode_known = config_.split_build;
    expect.mode_status = config_.mode_status(mode_differences);

    // Mismatch capture
    uint64_t first_mismatch = kNever;
    for (const CollectorEvent& event : events) {
        if (event.source != kSrcMismatch) continue;
        expect.mismatch_min += event.count_min;
        expect.mismatch_max = std::min<unsigned>(0xFFFF, expect.mismatch_max + event.count_max);
        if (event.earliest < first_mismatch) {
            first_mismatch = event.earliest;
            expect.mismatch_code = static_cast<uint8_t>(event.info);
            expect.mismatch_code_known = true;
        }
    }
    for (const CollectorEvent& event : events)
        if (event.source == kSrcMismatch && event.earliest != first_mismatch &&
            event.earliest < first_mismatch + kDetectionSlack)
            expect.mismatch_code_known = false;

    // First fault: any enabled event that no other enabled event surely precedes.
    // A disabled source only sets its sticky bit.
    auto enabled = [&](const CollectorEvent& event) { return config_.reaction(event.source) != kReactDisabled; };
    unsigned total_min = 0;
    unsigned total_max = 0;
    for (const CollectorEvent& event : events) {
        if (!enabled(event)) continue;
        total_min += event.count_min;
        total_max += event.count_max;
        if (event.count_max == 0) continue;
        bool preceded = false;
        for (const CollectorEvent& other : events)
            if (&other != &event && enabled(other) && other.count_min > 0 && other.latest < event.earliest)
                preceded = true;
        if (event.follows >= 0 && enabled(events[event.follows]) && events[event.follows].count_min > 0) preceded = true;
        if (preceded) continue;
        FirstFault first;
        first.source = event.source;
        first.info = info_word(event.source, event.info);
        first.info_known = event.info_known;
        expect.first_fault.insert(first);
    }
    expect.multiple = total_min >= 2 ? Tri::kYes : total_max <= 1 ? Tri::kNo : Tri::kEither;
    if (expect.irq_fault == Tri::kNo) {
        for (int source = 0; source < 32; source++)
            if ((expect.sticky_may & ~expect.sticky_must & (1u << source)) && config_.reaction(source) == kReactIrq)
                expect.irq_fault = Tri::kEither;
    }
}

// -----------------------------------------------------------------------------
// Collector state
// -----------------------------------------------------------------------------
std::vector<int> CollectorModel::fire(std::vector<SourceFire> fired) {
    std::sort(fired.begin(), fired.end(), [](const SourceFire& a, const SourceFire& b) { return a.source < b.source; });
    std::vector<int> acted;
    const SourceFire* first = nullptr;
    for (const SourceFire& one : fired) {
        bool rises = !sticky(one.source);
        sticky_[one.source / 32] |= 1u << (one.source % 32);
        int code = config_.reaction(one.source);
        if (code == kReactDisabled || (one.source >= kSrcInternal && !rises)) continue;
        if (!acted.empty() && acted.back() == one.source) continue;
        acted.push_back(one.source);
        if (!first) first = &one;
        switch (code) {
        case kReactNmi:      nmi_requests++; break;
        case kReactRollback: rollback_requests++; break;
        case kReactReset:    reset_request = true; break;
        case kReactFailSafe: fail_safe = true; break;
        default: break;
        }
    }
    if (acted.empty()) return acted;
    if (ff_valid || acted.size() >= 2) multiple = true;
    if (!ff_valid) {
        ff_valid = true;
        ff_source = first->source;
        ff_info = info_word(first->source, first->info);
    }
    return acted;
}

void CollectorModel::write_one_to_clear(int word, uint32_t ones) {
    if (word == 0) ones &= (1u << (config_.split_build ? kSrcMode + 1 : kSrcReservedFirst)) - 1;
    sticky_[word] &= ~ones;
}

void CollectorModel::fault_clear(uint32_t bits) {
    if (bits & 1u) {
        ff_valid = false;
        ff_source = 0;
        ff_info = 0;
        multiple = false;
    }
    if (bits & 2u) reset_request = false;
}

bool CollectorModel::irq_fault() const {
    for (int source = 0; source < kSrcCount; source++)
        if (sticky(source) && config_.reaction(source) == kReactIrq) return true;
    return false;
}

} // namespace ksl_model
