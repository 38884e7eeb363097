/* =============================================================================
 * jtag_rbb.c
 * Remote bitbang JTAG server for the TAP testbench
 * =============================================================================
 */

#include <arpa/inet.h>
#include <errno.h>
#include <netinet/in.h>
#include <poll.h>
#include <string.h>
#include <sys/socket.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

static int listen_fd = -1;
static int client_fd = -1;

/* Listens on a free loopback port and returns its number, or -1 */
int rbb_open(void)
{
    struct sockaddr_in addr;
    socklen_t len = sizeof(addr);
    int one = 1;

    listen_fd = socket(AF_INET, SOCK_STREAM, 0);
    if (listen_fd < 0) {
        return -1;
    }
    setsockopt(listen_fd, SOL_SOCKET, SO_REUSEADDR, &one, sizeof(one));
    memset(&addr, 0, sizeof(addr));
    addr.sin_family = AF_INET;
    addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
    addr.sin_port = 0;
    if (bind(listen_fd, (struct sockaddr *)&addr, sizeof(addr)) < 0 || listen(listen_fd, 1) < 0 ||
        getsockname(listen_fd, (struct sockaddr *)&addr, &len) < 0) {
        close(listen_fd);
        listen_fd = -1;
        return -1;
    }
    return ntohs(addr.sin_port);
}

/* Waits for the client; returns 0 once connected, -1 on timeout or error */
int rbb_accept(int timeout_ms)
{
    struct pollfd pfd = {listen_fd, POLLIN, 0};

    if (listen_fd < 0 || poll(&pfd, 1, timeout_ms) <= 0) {
        return -1;
    }
    client_fd = accept(listen_fd, NULL, NULL);
    return client_fd < 0 ? -1 : 0;
}

/* Next command byte, or -1 when the client has gone or stays silent */
int rbb_next(int timeout_ms)
{
    struct pollfd pfd = {client_fd, POLLIN, 0};
    unsigned char c;
    ssize_t n;

    if (client_fd < 0 || poll(&pfd, 1, timeout_ms) <= 0) {
        return -1;
    }
    do {
        n = read(client_fd, &c, 1);
    } while (n < 0 && errno == EINTR);
    return n == 1 ? c : -1;
}

void rbb_send(int value)
{
    char c = value ? '1' : '0';

    if (client_fd >= 0 && write(client_fd, &c, 1) != 1) {
        close(client_fd);
        client_fd = -1;
    }
}

void rbb_close(void)
{
    if (client_fd >= 0) {
        close(client_fd);
    }
    if (listen_fd >= 0) {
        close(listen_fd);
    }
    client_fd = -1;
    listen_fd = -1;
}

#ifdef __cplusplus
}
#endif
