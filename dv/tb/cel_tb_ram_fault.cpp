#include <cstdio>
#include <string>
#include <vector>

namespace {

struct Ram {
    std::string name;
    int width;
    int depth;
};

struct Fault {
    int ram;
    int word;
    int bit_a;
    int bit_b;
    bool on_read;
    long long due;
    bool done;
    long long done_at;
    int done_word;
};

// Every hierarchical block of the bench is a model of its own, with its own copy of each package
// variable, so the registry and the queue live here, where all models see one copy.
std::vector<Ram> rams;
std::vector<Fault> faults;
int open_faults = 0;
int flips_applied = 0;
long long now = 0;
std::string message;

// Inside a hierarchical block, %m carries the block's module name as one more level (for
// example u_t1_engine.cel_t1_engine.u_code). Instance names never begin with cel_, so such a
// level is dropped and the name reads as the design's hierarchy.
std::string plain_name(const std::string& full) {
    std::string out;
    size_t start = 0;
    bool first = true;
    while (start <= full.size()) {
        size_t dot = full.find('.', start);
        if (dot == std::string::npos) dot = full.size();
        std::string part = full.substr(start, dot - start);
        if (first || part.compare(0, 4, "cel_") != 0) {
            if (!out.empty()) out += '.';
            out += part;
        }
        first = false;
        start = dot + 1;
    }
    return out;
}

bool ends_at_dot(const std::string& full, const std::string& wanted) {
    if (full.size() < wanted.size()) return false;
    size_t start = full.size() - wanted.size();
    if (full.compare(start, wanted.size(), wanted) != 0) return false;
    return start == 0 || full[start - 1] == '.';
}

// a protected wrapper is found through its u_ram
bool name_matches(const std::string& full, const std::string& name) {
    return ends_at_dot(full, name) || ends_at_dot(full, name + ".u_ram");
}

}  // namespace

extern "C" {

int cel_ram_fault_register(const char* name, int width, int depth) {
    rams.push_back(Ram{plain_name(name), width, depth});
    return static_cast<int>(rams.size()) - 1;
}

void cel_ram_fault_set_cycle(long long cycle) { now = cycle; }

const char* cel_ram_fault_message() { return message.c_str(); }

const char* cel_ram_fault_name(int ram) {
    if (ram < 0 || ram >= static_cast<int>(rams.size())) return "";
    return rams[ram].name.c_str();
}

int cel_ram_fault_rams() { return static_cast<int>(rams.size()); }

int cel_ram_fault_width(int ram) {
    if (ram < 0 || ram >= static_cast<int>(rams.size())) return -1;
    return rams[ram].width;
}

int cel_ram_fault_depth(int ram) {
    if (ram < 0 || ram >= static_cast<int>(rams.size())) return -1;
    return rams[ram].depth;
}

// index of the queued fault, or -1 with the reason in cel_ram_fault_message
int cel_ram_fault_place(const char* name, int word, int bit_a, int bit_b, int on_read,
                        long long due) {
    std::string wanted(name);
    int found = -1;
    for (size_t i = 0; i < rams.size(); i++) {
        if (!name_matches(rams[i].name, wanted)) continue;
        if (found >= 0) {
            message = "ram fault: " + wanted + " names both " + rams[found].name + " and " +
                      rams[i].name;
            return -1;
        }
        found = static_cast<int>(i);
    }
    if (found < 0) {
        message = "ram fault: no RAM named " + wanted;
        return -1;
    }
    const Ram& ram = rams[found];
    if (word >= ram.depth || (word < 0 && !on_read) || bit_a < 0 || bit_a >= ram.width ||
        bit_b >= ram.width || bit_b == bit_a) {
        char text[160];
        std::snprintf(text, sizeof text, " has %d words of %d bits, not word %d bits %d %d",
                      ram.depth, ram.width, word, bit_a, bit_b);
        message = "ram fault: " + ram.name + text;
        return -1;
    }
    faults.push_back(Fault{found, word, bit_a, bit_b, on_read != 0, due, false, 0, -1});
    open_faults++;
    return static_cast<int>(faults.size()) - 1;
}

int cel_ram_fault_open() { return open_faults; }

int cel_ram_fault_flips() { return flips_applied; }

// Takes the first fault of this RAM that is due on this falling edge and marks it placed; the
// hook then flips its bits.
int cel_ram_fault_take(int ram, int read, int raddr, int* word, int* bit_a, int* bit_b,
                       long long* cycle) {
    if (open_faults == 0) return 0;
    for (Fault& fault : faults) {
        if (fault.done || fault.ram != ram) continue;
        int at = fault.word;
        bool due;
        if (fault.on_read) {
            at = raddr;
            due = read && (fault.word < 0 || fault.word == raddr);
        } else {
            due = now >= fault.due;
        }
        if (!due) continue;
        fault.done = true;
        fault.done_at = now;
        fault.done_word = at;
        open_faults--;
        flips_applied += (fault.bit_b >= 0) ? 2 : 1;
        *word = at;
        *bit_a = fault.bit_a;
        *bit_b = fault.bit_b;
        *cycle = now;
        return 1;
    }
    return 0;
}

int cel_ram_fault_count() { return static_cast<int>(faults.size()); }

// placed faults give their cycle and word, open ones their request
int cel_ram_fault_done(int index) {
    if (index < 0 || index >= static_cast<int>(faults.size())) return 0;
    return faults[index].done ? 1 : 0;
}

// cycle in which a fault was placed, -1 while it is open
long long cel_ram_fault_done_at(int index) {
    if (index < 0 || index >= static_cast<int>(faults.size()) || !faults[index].done) return -1;
    return faults[index].done_at;
}

const char* cel_ram_fault_describe(int index) {
    if (index < 0 || index >= static_cast<int>(faults.size())) {
        message = "no such fault";
        return message.c_str();
    }
    const Fault& fault = faults[index];
    char text[200];
    if (fault.done) {
        std::snprintf(text, sizeof text, " word %d bits %d %d placed in cycle %lld",
                      fault.done_word, fault.bit_a, fault.bit_b, fault.done_at);
    } else {
        std::snprintf(text, sizeof text, " word %d bits %d %d", fault.word, fault.bit_a,
                      fault.bit_b);
    }
    message = rams[fault.ram].name + text;
    return message.c_str();
}
}
