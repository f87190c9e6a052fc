#include "kernel.h"

#define ROWS 2048
#define PASSES 2
#define SUPPLIERS 512
#define PARTS 1024
#define CUSTOMERS 2048
#define MODES 8
#define CUTOFF 2400

// twelve columns, six of them dictionary codes
static int32_t quantity[ROWS];
static double price[ROWS];
static double discount[ROWS];
static double tax[ROWS];
static int32_t ship_date[ROWS];
static int64_t order_key[ROWS];
static uint8_t return_flag[ROWS];
static uint8_t line_status[ROWS];
static uint16_t ship_mode[ROWS];
static uint32_t supplier[ROWS];
static uint32_t part[ROWS];
static uint32_t customer[ROWS];

// dictionaries
static int64_t flag_weight[4];
static int64_t status_weight[2];
static int64_t mode_cost[MODES];
static int64_t supplier_nation[SUPPLIERS];
static int64_t part_brand[PARTS];
static int64_t customer_segment[CUSTOMERS];

struct totals {
    int64_t count;
    int64_t quantity;
    int64_t keys;
    int64_t codes;
    double price;
    double charge;
};

// Every column is read on every row and the predicate is applied as a mask. The mask comes
// from a shift, because a comparison lets the compiler skip the loads of rejected rows.
static void scan(struct totals *t)
{
    for (uint32_t i = 0; i < ROWS; i++) {
        int64_t keep = ~(((int64_t)CUTOFF - ship_date[i]) >> 63);
        double scale = (double)(keep & 1);
        double net = price[i] * (1.0 - discount[i]);
        int64_t codes = flag_weight[return_flag[i]] + status_weight[line_status[i]] + mode_cost[ship_mode[i]] +
            supplier_nation[supplier[i]] + part_brand[part[i]] + customer_segment[customer[i]];

        t->count += keep & 1;
        t->quantity += keep & quantity[i];
        t->keys += keep & order_key[i];
        t->codes += keep & codes;
        t->price += scale * net;
        t->charge += scale * net * (1.0 + tax[i]);
    }
}

int main(void)
{
    uint64_t seed = 0x5eed000cu;
    struct totals expected = {0};
    struct totals seen[PASSES] = {0};
    int errors = 0;

    for (uint32_t k = 0; k < 4; k++)
        flag_weight[k] = 1000 * (k + 1);
    for (uint32_t k = 0; k < 2; k++)
        status_weight[k] = 100 * (k + 1);
    for (uint32_t k = 0; k < MODES; k++)
        mode_cost[k] = 10 * (k + 1);
    for (uint32_t k = 0; k < SUPPLIERS; k++)
        supplier_nation[k] = (int64_t)(k * 7 % 25);
    for (uint32_t k = 0; k < PARTS; k++)
        part_brand[k] = (int64_t)(k * 11 % 50) << 8;
    for (uint32_t k = 0; k < CUSTOMERS; k++)
        customer_segment[k] = (int64_t)(k * 3 % 5) << 16;

    // columns from two random words a row, totals computed from the values as written
    for (uint32_t i = 0; i < ROWS; i++) {
        uint64_t a = rng_next(&seed);
        uint64_t b = rng_next(&seed);
        uint32_t flag = a & 3;
        uint32_t status = (a >> 2) & 1;
        uint32_t mode = (a >> 3) & (MODES - 1);
        uint32_t supp = (a >> 6) & (SUPPLIERS - 1);
        uint32_t prt = (a >> 15) & (PARTS - 1);
        uint32_t cust = (a >> 25) & (CUSTOMERS - 1);
        int32_t date = (int32_t)((a >> 36) % 2560);
        int32_t qty = (int32_t)(1 + ((a >> 48) & 63));
        double p = (double)(100 + (b & 0xffff)) / 100.0;
        double disc = (double)((b >> 16) & 15) / 100.0;
        double tx = (double)((b >> 20) & 7) / 100.0;
        int64_t key = 4 * (int64_t)i + (int64_t)((b >> 24) & 3);

        quantity[i] = qty;
        price[i] = p;
        discount[i] = disc;
        tax[i] = tx;
        ship_date[i] = date;
        order_key[i] = key;
        return_flag[i] = (uint8_t)flag;
        line_status[i] = (uint8_t)status;
        ship_mode[i] = (uint16_t)mode;
        supplier[i] = supp;
        part[i] = prt;
        customer[i] = cust;

        if (date <= CUTOFF) {
            expected.count++;
            expected.quantity += qty;
            expected.keys += key;
            expected.codes += 1000 * (flag + 1) + 100 * (status + 1) + 10 * (mode + 1) + supp * 7 % 25 +
                ((int64_t)(prt * 11 % 50) << 8) + ((int64_t)(cust * 3 % 5) << 16);
            expected.price += p * (1.0 - disc);
            expected.charge += p * (1.0 - disc) * (1.0 + tx);
        }
    }

    for (int pass = 0; pass < PASSES; pass++) {
        scan(&seen[pass]);
        errors += seen[pass].count != expected.count || seen[pass].quantity != expected.quantity ||
            seen[pass].keys != expected.keys || seen[pass].codes != expected.codes ||
            seen[pass].price != expected.price || seen[pass].charge != expected.charge;
    }
    return errors != 0;
}
