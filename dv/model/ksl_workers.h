// =============================================================================
// ksl_workers.h : forked campaign workers and their result lines
// =============================================================================
#pragma once

#include <poll.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdio>
#include <functional>
#include <string>
#include <utility>
#include <vector>

// Runs work(index) for every index below count, spread over jobs forked
// workers, and returns the lines the workers print. Every pipe is drained as
// it fills, so that no worker waits on a full pipe while another is read.
inline std::vector<std::string> run_workers(int jobs, int count, const std::function<std::string(int)>& work) {
    std::vector<std::pair<pid_t, int>> workers;
    std::fflush(stdout);
    for (int job = 0; job < jobs; job++) {
        int channel[2];
        if (pipe(channel) != 0) break;
        pid_t child = fork();
        if (child == 0) {
            close(channel[0]);
            FILE* output = fdopen(channel[1], "w");
            for (int index = job; index < count; index += jobs) std::fputs(work(index).c_str(), output);
            std::fclose(output);
            _exit(0);
        }
        close(channel[1]);
        workers.push_back({child, channel[0]});
    }

    // Drain
    std::vector<std::string> lines;
    std::vector<std::string> pending(workers.size());
    std::vector<pollfd> open;
    for (const auto& worker : workers) open.push_back({worker.second, POLLIN, 0});
    size_t remaining = open.size();
    while (remaining > 0) {
        if (poll(open.data(), open.size(), -1) < 0) break;
        for (size_t job = 0; job < open.size(); job++) {
            if (open[job].fd < 0 || !(open[job].revents & (POLLIN | POLLHUP | POLLERR))) continue;
            char buffer[8192];
            ssize_t got = read(open[job].fd, buffer, sizeof buffer);
            if (got <= 0) {
                close(open[job].fd);
                open[job].fd = -1;
                remaining--;
                continue;
            }
            pending[job].append(buffer, static_cast<size_t>(got));
            for (size_t end; (end = pending[job].find('\n')) != std::string::npos;) {
                lines.push_back(pending[job].substr(0, end));
                pending[job].erase(0, end + 1);
            }
        }
    }

    for (const auto& worker : workers) {
        int status = 0;
        waitpid(worker.first, &status, 0);
    }
    return lines;
}
