// Reads a constant table from the generated table package
#pragma once

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

// Returns the values of "NAME[...] = '{ ... };" in the package, in index order
inline std::vector<long> read_table(const std::string& path, const std::string& name) {
    std::ifstream file(path);
    if (!file) {
        std::printf("FAIL: cannot open %s\n", path.c_str());
        std::exit(1);
    }
    std::stringstream buffer;
    buffer << file.rdbuf();
    const std::string text = buffer.str();
    const size_t at = text.find(" " + name + "[");
    if (at == std::string::npos) {
        std::printf("FAIL: table %s not found in %s\n", name.c_str(), path.c_str());
        std::exit(1);
    }
    const size_t open = text.find("'{", at);
    const size_t close = text.find("};", open);
    std::vector<long> values;
    std::stringstream body(text.substr(open + 2, close - open - 2));
    std::string item;
    while (std::getline(body, item, ',')) {
        const size_t tick = item.find('\'');
        if (tick == std::string::npos) continue;
        bool negative = item.find('-') < tick;
        size_t digits = tick + 1;
        while (digits < item.size() && (item[digits] == 's' || item[digits] == 'd')) digits++;
        long value = std::strtol(item.c_str() + digits, nullptr, 10);
        values.push_back(negative ? -value : value);
    }
    return values;
}
