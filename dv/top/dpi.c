/* Register offsets and reference model processes for the top-level testbench */
#define _GNU_SOURCE
#include <errno.h>
#include <dirent.h>
#include <fcntl.h>
#include <poll.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>
#include "../../include/clm_regs.h"

#ifdef __cplusplus
extern "C" int clm_tb_reg(const char *name, int index);
extern "C" const char *clm_tb_model(const char *command, const char *request, int timeout);
extern "C" int clm_tb_events_open(const char *path);
extern "C" void clm_tb_events_line(int file, const char *text);
extern "C" void clm_tb_events_hit(int file, int chan, int spad, int offset);
extern "C" int clm_tb_events_close(int file);
#endif

int clm_tb_reg(const char *name, int index)
{
    if (!strcmp(name, "ID")) return CLM_ID;
    if (!strcmp(name, "BUILD")) return CLM_BUILD;
    if (!strcmp(name, "CTRL")) return CLM_CTRL;
    if (!strcmp(name, "STATUS")) return CLM_STATUS;
    if (!strcmp(name, "IRQ_STATUS")) return CLM_IRQ_STATUS;
    if (!strcmp(name, "IRQ_ENABLE")) return CLM_IRQ_ENABLE;
    if (!strcmp(name, "LINE")) return CLM_LINE;
    if (!strcmp(name, "PERIOD")) return CLM_PERIOD;
    if (!strcmp(name, "LINE_COUNT")) return CLM_LINE_COUNT;
    if (!strcmp(name, "DITHER")) return CLM_DITHER;
    if (!strcmp(name, "COINC")) return CLM_COINC;
    if (!strcmp(name, "BLANK")) return CLM_BLANK;
    if (!strcmp(name, "PEAK")) return CLM_PEAK;
    if (!strcmp(name, "SPATIAL")) return CLM_SPATIAL;
    if (!strcmp(name, "SPATIAL_N_SHIFT")) return CLM_SPATIAL_N_SHIFT;
    if (!strcmp(name, "SPATIAL_WIN_SHIFT")) return CLM_SPATIAL_WIN_SHIFT;
    if (!strcmp(name, "WALK")) return CLM_WALK(index);
    if (!strcmp(name, "CH_MASK")) return CLM_CH_MASK(index);
    if (!strcmp(name, "CH_T0")) return CLM_CH_T0(index);
    if (!strcmp(name, "CH_CAL")) return CLM_CH_CAL(index);
    if (!strcmp(name, "CH_SINGLES")) return CLM_CH_SINGLES(index);
    if (!strcmp(name, "CH_ACCEPTS")) return CLM_CH_ACCEPTS(index);
    if (!strcmp(name, "ID_VALUE")) return (int)CLM_ID_VALUE;
    if (!strcmp(name, "CTRL_EN")) return CLM_CTRL_EN;
    if (!strcmp(name, "CTRL_UPDATE")) return CLM_CTRL_UPDATE;
    if (!strcmp(name, "CTRL_CNT_CLR")) return CLM_CTRL_CNT_CLR;
    if (!strcmp(name, "STATUS_BUSY")) return CLM_STATUS_BUSY;
    if (!strcmp(name, "DITHER_EN")) return CLM_DITHER_EN;
    if (!strcmp(name, "COINC_WINDOW_SHIFT")) return CLM_COINC_WINDOW_SHIFT;
    if (!strcmp(name, "COINC_HOLDOFF_SHIFT")) return CLM_COINC_HOLDOFF_SHIFT;
    if (!strcmp(name, "LINE_KF_SHIFT")) return CLM_LINE_KF_SHIFT;
    if (!strcmp(name, "PEAK_CFAR_K_SHIFT")) return CLM_PEAK_CFAR_K_SHIFT;
    if (!strcmp(name, "PEAK_MIN_SEP_SHIFT")) return CLM_PEAK_MIN_SEP_SHIFT;
    return -1;
}

/* Model processes, one for each command, started at its first request */
#define MODEL_MAX 4
#define ANSWER_MAX 4096

struct model {
    char *command;
    pid_t pid;
    int to;
    int from;
    unsigned long serial;
    char answer[ANSWER_MAX];
    size_t have;
};

static struct model models[MODEL_MAX];
static int model_count;
static char reason[ANSWER_MAX + 256];

/* Ends a model process and waits for it, so that its CPU time is counted
   with the simulator's. Returns its exit status as the shell gives it. */
static int model_stop(struct model *m, int kill_it)
{
    int status = 0;

    if (m->to >= 0) close(m->to);
    if (m->from >= 0) close(m->from);
    m->to = -1;
    m->from = -1;
    if (m->pid <= 0) return -1;
    if (kill_it) kill(m->pid, SIGKILL);
    while (waitpid(m->pid, &status, 0) < 0 && errno == EINTR) {
    }
    m->pid = 0;
    if (WIFEXITED(status)) return WEXITSTATUS(status);
    if (WIFSIGNALED(status)) return 128 + WTERMSIG(status);
    return -1;
}

static void models_stop(void)
{
    for (int i = 0; i < model_count; i++) model_stop(&models[i], 0);
}

static int model_start(struct model *m, const char *command)
{
    int request[2];
    int reply[2];
    long open_max;

    m->to = -1;
    m->from = -1;
    if (pipe2(request, O_CLOEXEC) != 0) return -1;
    if (pipe2(reply, O_CLOEXEC) != 0) {
        close(request[0]);
        close(request[1]);
        return -1;
    }

    /* Buffered output of the simulator would otherwise be written twice */
    fflush(NULL);
    open_max = sysconf(_SC_OPEN_MAX);
    if (open_max < 0 || open_max > 65536) open_max = 65536;
    m->pid = fork();
    if (m->pid == 0) {
        dup2(request[0], 0);
        dup2(reply[1], 1);

        /* The model keeps no descriptor of the simulator's own files or of
           another model's pipes, so no end of a pipe outlives its owner */
        for (int fd = 3; fd < open_max; fd++) close(fd);
        execl("/bin/sh", "sh", "-c", command, (char *)NULL);
        _exit(127);
    }
    close(request[0]);
    close(reply[1]);
    if (m->pid < 0) {
        close(request[1]);
        close(reply[0]);
        m->pid = 0;
        return -1;
    }
    m->to = request[1];
    m->from = reply[0];
    return 0;
}

static const char *model_fail(struct model *m, const char *what)
{
    int status = model_stop(m, 1);
    snprintf(reason, sizeof reason, "%s (model process status %d)", what, status);
    return reason;
}

static int write_all(int fd, const char *text, size_t length)
{
    while (length > 0) {
        ssize_t done = write(fd, text, length);
        if (done < 0 && errno == EINTR) continue;
        if (done <= 0) return -1;
        text += done;
        length -= (size_t)done;
    }
    return 0;
}

static double seconds_now(void)
{
    struct timespec now;
    clock_gettime(CLOCK_MONOTONIC, &now);
    return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}

/* CPU seconds of a process and of every process below it, from /proc */
static double tree_seconds(pid_t root)
{
    static pid_t parents[1 << 16];
    static double own[1 << 16];
    static pid_t pids[1 << 16];
    double ticks = (double)sysconf(_SC_CLK_TCK);
    double total = 0;
    int count = 0;
    int grown = 1;
    char in_tree[1 << 16];
    char path[64];
    char text[1024];
    DIR *dir = opendir("/proc");
    struct dirent *entry;

    if (!dir) return -1;
    while ((entry = readdir(dir)) != NULL && count < (1 << 16)) {
        unsigned long utime, stime;
        long cutime, cstime;
        int ppid;
        char *close_paren;
        FILE *f;
        pid_t pid = (pid_t)atoi(entry->d_name);
        if (pid <= 0) continue;
        snprintf(path, sizeof path, "/proc/%d/stat", (int)pid);
        f = fopen(path, "r");
        if (!f) continue;
        if (!fgets(text, sizeof text, f)) text[0] = 0;
        fclose(f);

        /* The command name may hold spaces, so the fields are read after it */
        close_paren = strrchr(text, ')');
        if (!close_paren) continue;
        if (sscanf(close_paren + 2, "%*c %d %*d %*d %*d %*d %*u %*u %*u %*u %*u %lu %lu %ld %ld",
                   &ppid, &utime, &stime, &cutime, &cstime) != 5)
            continue;
        pids[count] = pid;
        parents[count] = (pid_t)ppid;
        own[count] = (double)(utime + stime + (unsigned long)(cutime + cstime)) / ticks;
        count++;
    }
    closedir(dir);

    memset(in_tree, 0, (size_t)count);
    for (int i = 0; i < count; i++) in_tree[i] = pids[i] == root;
    while (grown) {
        grown = 0;
        for (int i = 0; i < count; i++) {
            if (in_tree[i]) continue;
            for (int j = 0; j < count; j++) {
                if (in_tree[j] && pids[j] == parents[i]) {
                    in_tree[i] = 1;
                    grown = 1;
                    break;
                }
            }
        }
    }
    for (int i = 0; i < count; i++)
        if (in_tree[i]) total += own[i];
    return total;
}

/* Reads one answer line into m->answer. Returns 0, or -1 with reason set.
   The cycle watchdog cannot run while the simulator waits here, so a model
   that uses no CPU for idle seconds fails the request, and so does one that
   uses more than busy seconds of CPU on it. The limit is on CPU and not on
   the wall clock, because a dense line took over 300 s of wall time on a
   loaded machine. */
static int read_line(struct model *m, int idle, int busy)
{
    double start = tree_seconds(m->pid);
    double seen = start;
    double seen_at = seconds_now();

    m->have = 0;
    for (;;) {
        struct pollfd wait_for = {m->from, POLLIN, 0};
        int ready;
        ssize_t got;

        ready = poll(&wait_for, 1, 1000);
        if (ready < 0 && errno == EINTR) continue;
        if (ready < 0) {
            snprintf(reason, sizeof reason, "poll failed: %s", strerror(errno));
            return -1;
        }
        if (ready == 0) {
            double used = tree_seconds(m->pid);
            if (used > seen) {
                seen = used;
                seen_at = seconds_now();
            }
            if (seconds_now() - seen_at > idle) {
                snprintf(reason, sizeof reason, "no answer, and no CPU used for %d s", idle);
                return -1;
            }
            if (used - start > busy) {
                snprintf(reason, sizeof reason, "no answer after %d s of CPU", busy);
                return -1;
            }
            continue;
        }

        /* One byte at a time, so nothing past the answer is taken */
        got = read(m->from, m->answer + m->have, 1);
        if (got < 0 && errno == EINTR) continue;
        if (got <= 0) {
            snprintf(reason, sizeof reason, "the model process closed its output");
            return -1;
        }
        if (m->answer[m->have] == '\n') {
            m->answer[m->have] = 0;
            return 0;
        }
        if (++m->have == ANSWER_MAX - 1) {
            snprintf(reason, sizeof reason, "an answer line of over %d bytes", ANSWER_MAX);
            return -1;
        }
    }
}

/* Sends one request line and returns the answer: "OK", or the reason of the
   failure. Each request carries a serial number that the answer must repeat,
   so an answer of an earlier request is never taken for this one. A process
   that failed is not started again, so every later request of the test
   fails as well. */
const char *clm_tb_model(const char *command, const char *request, int timeout)
{
    struct model *m = NULL;
    struct sigaction ignore;
    struct sigaction old;
    char tag[32];
    char *line;
    size_t tag_length;
    int sent;

    for (int i = 0; i < model_count; i++)
        if (!strcmp(models[i].command, command)) m = &models[i];
    if (!m) {
        if (model_count == MODEL_MAX) return "too many model commands";
        m = &models[model_count++];
        m->command = strdup(command);
        if (model_count == 1) atexit(models_stop);
        if (!m->command || model_start(m, command) != 0) {
            snprintf(reason, sizeof reason, "cannot start '%s'", command);
            model_stop(m, 1);
            return reason;
        }
    }
    if (m->to < 0) return "the model process has ended";
    if (strchr(request, '\n')) return model_fail(m, "a request of more than one line");

    m->serial++;
    tag_length = (size_t)snprintf(tag, sizeof tag, "@%lu ", m->serial);
    line = (char *)malloc(tag_length + strlen(request) + 2);
    if (!line) return model_fail(m, "out of memory");
    sprintf(line, "%s%s\n", tag, request);

    /* A write to a process that has ended must fail, not stop the simulator */
    memset(&ignore, 0, sizeof ignore);
    ignore.sa_handler = SIG_IGN;
    sigaction(SIGPIPE, &ignore, &old);
    sent = write_all(m->to, line, strlen(line)) == 0;
    sigaction(SIGPIPE, &old, NULL);
    free(line);
    if (!sent) return model_fail(m, "the model process took no request");

    if (read_line(m, timeout, 4 * timeout) != 0) {
        char what[sizeof reason];
        snprintf(what, sizeof what, "%s", reason);
        return model_fail(m, what);
    }
    if (strncmp(m->answer, tag, tag_length) != 0) {
        char what[sizeof reason];
        snprintf(what, sizeof what, "answer '%.200s' to request %s", m->answer, tag);
        return model_fail(m, what);
    }
    return m->answer + tag_length;
}

/* Event files, written here because formatting every hit in the simulator
   took most of its time in the dense tests */
#define EVENT_FILES 4

static FILE *event_files[EVENT_FILES];

int clm_tb_events_open(const char *path)
{
    for (int i = 0; i < EVENT_FILES; i++) {
        if (event_files[i]) continue;
        event_files[i] = fopen(path, "w");
        if (!event_files[i]) return -1;
        setvbuf(event_files[i], NULL, _IOFBF, 1 << 20);
        return i;
    }
    return -1;
}

static FILE *event_file(int file)
{
    return file >= 0 && file < EVENT_FILES ? event_files[file] : NULL;
}

void clm_tb_events_line(int file, const char *text)
{
    FILE *f = event_file(file);
    if (f) fprintf(f, "%s\n", text);
}

void clm_tb_events_hit(int file, int chan, int spad, int offset)
{
    FILE *f = event_file(file);
    if (f) fprintf(f, "hit %d %d %d\n", chan, spad, offset);
}

/* Closes the file and returns the bytes written, or -1 after any error,
   so that a short file fails the test */
int clm_tb_events_close(int file)
{
    FILE *f = event_file(file);
    long bytes;
    int failed;

    if (!f) return -1;
    event_files[file] = NULL;
    bytes = ftell(f);
    failed = ferror(f) != 0;
    if (fclose(f) != 0 || failed || bytes < 0 || bytes > 0x7fffffffL) return -1;
    return (int)bytes;
}
