/* remote_bitbang server for the testbench */

#include <errno.h>
#include <netinet/in.h>
#include <poll.h>
#include <stdio.h>
#include <string.h>
#include <sys/socket.h>
#include <unistd.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define RBB_TIMEOUT_MS 20000

static int listen_fd = -1;
static int client_fd = -1;

/* Listen on the loopback address; port 0 picks a free one. Returns the port or -1. */
int rbb_listen(int port)
{
    struct sockaddr_in addr;
    socklen_t length = sizeof(addr);
    int one = 1;

    listen_fd = socket(AF_INET, SOCK_STREAM, 0);
    if (listen_fd < 0)
        return -1;
    setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
    memset(&addr, 0, sizeof(addr));
    addr.sin_family = AF_INET;
    addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    addr.sin_port = htons((unsigned short)port);
    if (bind(listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0 || listen(listen_fd, 1) < 0)
        return -1;
    if (getsockname(listen_fd, (struct sockaddr *)&addr, &length) < 0)
        return -1;
    return ntohs(addr.sin_port);
}

/* Wait for OpenOCD to connect. Returns 0, or -1 on time-out or error. */
int rbb_accept(void)
{
    struct pollfd waiting = {listen_fd, POLLIN, 0};

    if (poll(&waiting, 1, RBB_TIMEOUT_MS) <= 0)
        return -1;
    client_fd = accept(listen_fd, NULL, NULL);
    return client_fd < 0 ? -1 : 0;
}

/*
 * Take one command. Returns 0 for a pin write (pins = tck<<2 | tms<<1 | tdi),
 * 1 for a TDO read, which is answered with tdo, 2 for a reset change
 * (pins bit 1 = TRST asserted), 3 for a command without effect, 4 when the
 * client quits or closes, and -1 on time-out or error.
 */
int rbb_command(int tdo, int *pins)
{
    struct pollfd waiting = {client_fd, POLLIN, 0};
    char command;
    char reply;
    ssize_t n;

    if (poll(&waiting, 1, RBB_TIMEOUT_MS) <= 0)
        return -1;
    n = read(client_fd, &command, 1);
    if (n == 0)
        return 4;
    if (n < 0)
        return errno == EINTR ? 3 : -1;
    if (command >= '0' && command <= '7') {
        *pins = command - '0';
        return 0;
    }
    switch (command) {
    case 'R':
        reply = tdo ? '1' : '0';
        return write(client_fd, &reply, 1) == 1 ? 1 : -1;
    case 'r':
    case 's':
        *pins = 0;
        return 2;
    case 't':
    case 'u':
        *pins = 2;
        return 2;
    case 'Q':
        return 4;
    default:
        return 3;
    }
}

void rbb_close(void)
{
    if (client_fd >= 0)
        close(client_fd);
    if (listen_fd >= 0)
        close(listen_fd);
    client_fd = -1;
    listen_fd = -1;
}

#ifdef __cplusplus
}
#endif
