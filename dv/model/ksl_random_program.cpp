// =============================================================================
// ksl_random_program.cpp : random test program for one seed
// =============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

namespace {

// -----------------------------------------------------------------------------
// Register use
// -----------------------------------------------------------------------------
// s0 holds the device base, s1 the data buffer, s2 the device error range,
// s3 a write-only sink page and a7 the loop count. The testbench may answer
// writes to the sink with an error, so the program never reads it back.
const char* const kWork[] = {"t0", "t1", "t2", "t3", "t4", "t5", "t6", "a0", "a1", "a2", "a3", "a4", "a5", "a6"};
constexpr int kWorkCount   = 14;
constexpr int kBufferBytes = 256;

// Device registers the program may touch
constexpr int kDevStatus   = 0x000;
constexpr int kDevSet      = 0x004;
constexpr int kDevTxFifo   = 0x008;
constexpr int kDevRxFifo   = 0x00C;
constexpr int kDevTxCount  = 0x010;
constexpr int kDevTxSum    = 0x014;
constexpr int kDevDoorbell = 0x018;
constexpr int kDevDbSum    = 0x01C;
constexpr int kDevScratch  = 0x020;

class Generator {
public:
    explicit Generator(uint32_t seed) : random_(seed) {}

    int pick(int count) { return static_cast<int>(random_() % static_cast<uint32_t>(count)); }
    const char* work() { return kWork[pick(kWorkCount)]; }
    void emit(const std::string& line) { std::printf("  %s\n", line.c_str()); }

    // -------------------------------------------------------------------------
    // Blocks
    // -------------------------------------------------------------------------
    void arithmetic() {
        static const char* const ops[] = {"add", "sub", "xor", "or", "and", "sll", "srl", "sra", "slt", "sltu", "mul", "mulh", "mulhu", "div", "divu", "rem", "remu"};
        char text[96];
        std::snprintf(text, sizeof text, "%s %s, %s, %s", ops[pick(17)], work(), work(), work());
        emit(text);
    }

    void immediate() {
        static const char* const ops[] = {"addi", "xori", "ori", "andi", "slti", "sltiu"};
        char text[96];
        std::snprintf(text, sizeof text, "%s %s, %s, %d", ops[pick(6)], work(), work(), pick(4096) - 2048);
        emit(text);
        if (pick(4) == 0) {
            std::snprintf(text, sizeof text, "li %s, 0x%08x", work(), static_cast<unsigned>(random_()));
            emit(text);
        }
    }

    // Aligned loads and stores in the buffer, with partial overlaps
    void memory() {
        static const char* const stores[] = {"sb", "sh", "sw"};
        static const char* const loads[] = {"lb", "lbu", "lh", "lhu", "lw"};
        static const int load_sizes[] = {1, 1, 2, 2, 4};
        char text[96];
        int count = 1 + pick(4);
        for (int i = 0; i < count; i++) {
            if (pick(2)) {
                int size_index = pick(3);
                int size = 1 << size_index;
                int offset = pick(kBufferBytes / size) * size;
                std::snprintf(text, sizeof text, "%s %s, %d(s1)", stores[size_index], work(), offset);
            } else {
                int index = pick(5);
                int offset = pick(kBufferBytes / load_sizes[index]) * load_sizes[index];
                std::snprintf(text, sizeof text, "%s %s, %d(s1)", loads[index], work(), offset);
            }
            emit(text);
        }
    }

    // Misaligned word load: traps without a request, the handler steps over it
    void misaligned() {
        char text[96];
        std::snprintf(text, sizeof text, ".option push; .option norvc; lw %s, %d(s1); .option pop", work(),
                      4 * pick(kBufferBytes / 4 - 1) + 1 + pick(3));
        emit(text);
    }

    // Independent loads into distinct registers, so that four can be outstanding
    void burst() {
        char text[96];
        int first = pick(kWorkCount);
        bool device = pick(3) == 0;
        for (int i = 0; i < 4; i++) {
            const char* target = kWork[(first + i) % kWorkCount];
            if (device) std::snprintf(text, sizeof text, "lw %s, %d(s0)", target, kDevRxFifo);
            else std::snprintf(text, sizeof text, "lw %s, %d(s1)", target, 4 * pick(kBufferBytes / 4));
            emit(text);
        }
    }

    void sink() {
        char text[96];
        std::snprintf(text, sizeof text, "sw %s, %d(s3)", work(), 4 * pick(64));
        emit(text);
    }

    void device() {
        char text[96];
        switch (pick(9)) {
        case 0:
            std::snprintf(text, sizeof text, "sw %s, %d(s0)", work(), kDevTxFifo);
            break;
        case 1:
            std::snprintf(text, sizeof text, "lw %s, %d(s0)", work(), kDevRxFifo);
            break;
        case 2:
            std::snprintf(text, sizeof text, "lw %s, %d(s0)", work(), kDevStatus);
            break;
        case 3:
            std::snprintf(text, sizeof text, "sw %s, %d(s0)", work(), kDevScratch);
            break;
        case 4:
            std::snprintf(text, sizeof text, "lw %s, %d(s0)", work(), pick(2) ? kDevScratch : kDevTxSum);
            break;
        case 5:
            std::snprintf(text, sizeof text, "sw %s, %d(s0)", work(), kDevSet);
            break;
        case 6:
            // Descriptor in the buffer, then the doorbell
            emit("sw t0, 0(s1)");
            emit("sw t1, 4(s1)");
            emit("sw t2, 8(s1)");
            emit("sw t3, 12(s1)");
            std::snprintf(text, sizeof text, "sw s1, %d(s0)", kDevDoorbell);
            emit(text);
            std::snprintf(text, sizeof text, "lw %s, %d(s0)", work(), kDevDbSum);
            break;
        case 7:
            std::snprintf(text, sizeof text, "lw %s, %d(s0)", work(), kDevTxCount);
            break;
        default:
            // Error range: a load access fault with a request
            std::snprintf(text, sizeof text, ".option push; .option norvc; lw %s, %d(s2); .option pop", work(),
                          4 * pick(16));
            break;
        }
        emit(text);
    }

    void branch(int label) {
        static const char* const ops[] = {"beq", "bne", "blt", "bge", "bltu", "bgeu"};
        char text[96];
        std::snprintf(text, sizeof text, "%s %s, %s, 1%df", ops[pick(6)], work(), work(), label);
        emit(text);
        int skipped = 1 + pick(3);
        for (int i = 0; i < skipped; i++) pick(2) ? arithmetic() : memory();
        std::printf("1%d:\n", label);
    }

    void loop(int label) {
        char text[96];
        emit("li a7, " + std::to_string(2 + pick(4)));
        std::printf("2%d:\n", label);
        int body = 2 + pick(4);
        for (int i = 0; i < body; i++) pick(3) ? arithmetic() : memory();
        if (pick(3) == 0) {
            std::snprintf(text, sizeof text, "sw a7, %d(s0)", kDevTxFifo);
            emit(text);
        }
        emit("addi a7, a7, -1");
        std::snprintf(text, sizeof text, "bnez a7, 2%db", label);
        emit(text);
    }

    void program(int blocks) {
        std::printf("#include \"ksl_test.h\"\n\n");
        std::printf("  .text\n  .globl test_main\ntest_main:\n");
        emit("li s0, DEV_BASE");
        emit("la s1, random_buffer");
        emit("li s2, DEV_ERROR");
        emit("li s3, 0x8000D000");
        for (int i = 0; i < kWorkCount; i++) {
            char text[64];
            std::snprintf(text, sizeof text, "li %s, 0x%08x", kWork[i], static_cast<unsigned>(random_()));
            emit(text);
        }
        for (int block = 0; block < blocks; block++) {
            int kind = pick(22);
            if (kind == 21) burst();
            else if (kind == 20) sink();
            else if (kind < 6) arithmetic();
            else if (kind < 8) immediate();
            else if (kind < 13) memory();
            else if (kind < 16) device();
            else if (kind < 18) branch(block);
            else if (kind < 19) loop(block);
            else misaligned();
        }
        emit("ret");
        std::printf("\n  .data\n  .align 4\nrandom_buffer:\n");
        for (int word = 0; word < kBufferBytes / 4; word++)
            std::printf("  .word 0x%08x\n", static_cast<unsigned>(random_()));
    }

private:
    std::mt19937 random_;
};

} // namespace

int main(int argc, char** argv) {
    if (argc != 3) {
        std::fprintf(stderr, "usage: %s <seed> <blocks>\n", argv[0]);
        return 2;
    }
    Generator generator(static_cast<uint32_t>(std::strtoul(argv[1], nullptr, 0)));
    generator.program(std::atoi(argv[2]));
    return 0;
}
