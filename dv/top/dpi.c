/* Register offsets and reference model processes for the top-level testbench */
#define _POSIX_C_SOURCE 200809L
#include <fcntl.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>
#include "../../include/clm_regs.h"

#ifdef __cplusplus
extern "C" int clm_tb_reg(const char *name, int index);
extern "C" const char *clm_tb_model(const char *command, const char *request);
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

struct model {
    char *command;
    pid_t pid;
    FILE *to;
    FILE *from;
};

static struct model models[MODEL_MAX];
static int model_count;
static char *answer;
static size_t answer_size;
static char reason[512];

/* Ends a model process and waits for it, so its CPU time is counted with
   the simulator's. Returns its exit status as the shell gives it. */
static int model_stop(struct model *m)
{
    int status = 0;

    if (m->to) fclose(m->to);
    if (m->from) fclose(m->from);
    m->to = NULL;
    m->from = NULL;
    if (m->pid > 0 && waitpid(m->pid, &status, 0) == m->pid) {
        m->pid = 0;
        if (WIFEXITED(status)) return WEXITSTATUS(status);
        if (WIFSIGNALED(status)) return 128 + WTERMSIG(status);
    }
    m->pid = 0;
    return -1;
}

static void models_stop(void)
{
    for (int i = 0; i < model_count; i++) model_stop(&models[i]);
}

static int model_start(struct model *m, const char *command)
{
    int request[2];
    int reply[2];

    if (pipe(request) != 0) return -1;
    if (pipe(reply) != 0) {
        close(request[0]);
        close(request[1]);
        return -1;
    }

    /* The testbench's own ends stay out of later children */
    fcntl(request[1], F_SETFD, FD_CLOEXEC);
    fcntl(reply[0], F_SETFD, FD_CLOEXEC);

    fflush(stdout);
    fflush(stderr);
    m->pid = fork();
    if (m->pid == 0) {
        dup2(request[0], 0);
        dup2(reply[1], 1);
        close(request[0]);
        close(request[1]);
        close(reply[0]);
        close(reply[1]);
        execl("/bin/sh", "sh", "-c", command, (char *)NULL);
        _exit(127);
    }
    close(request[0]);
    close(reply[1]);
    if (m->pid < 0) {
        close(request[1]);
        close(reply[0]);
        return -1;
    }
    m->to = fdopen(request[1], "w");
    m->from = fdopen(reply[0], "r");
    m->command = strdup(command);
    if (!m->to || !m->from || !m->command) return -1;
    return 0;
}

/* Sends one request line and returns the answer line: "OK", or the reason
   of the failure. A process that has ended is not started again, so every
   later request of the test fails as well. */
const char *clm_tb_model(const char *command, const char *request)
{
    struct model *m = NULL;
    struct sigaction ignore;
    struct sigaction old;
    ssize_t length;
    int sent;

    for (int i = 0; i < model_count; i++)
        if (!strcmp(models[i].command, command)) m = &models[i];
    if (!m) {
        if (model_count == MODEL_MAX) return "too many model commands";
        m = &models[model_count++];
        if (model_count == 1) atexit(models_stop);
        if (model_start(m, command) != 0) {
            snprintf(reason, sizeof reason, "cannot start '%s'", command);
            if (!m->command) m->command = strdup(command);
            model_stop(m);
            return reason;
        }
    }
    if (!m->to) return "the model process has ended";

    /* A write to a process that has ended must fail, not stop the simulator */
    memset(&ignore, 0, sizeof ignore);
    ignore.sa_handler = SIG_IGN;
    sigaction(SIGPIPE, &ignore, &old);
    sent = fprintf(m->to, "%s\n", request) >= 0 && fflush(m->to) == 0;
    sigaction(SIGPIPE, &old, NULL);

    length = sent ? getline(&answer, &answer_size, m->from) : -1;
    if (length <= 0) {
        int status = model_stop(m);
        snprintf(reason, sizeof reason, "the model process ended with status %d", status);
        return reason;
    }
    if (answer[length - 1] == '\n') answer[length - 1] = 0;
    return answer;
}
